// Read data that the macro models return where a macro leaves it undefined.
package macro_model_pkg;

  localparam int unsigned MaxWordBits = 256;  // widest macro word

  // A two-state simulator has no X, so a read that the macro leaves undefined returns
  // random bits there. A caller that uses such data then fails its checks. The word is
  // random in its low bits only, and a caller takes its own width of it.
  function automatic logic [MaxWordBits-1:0] undefined_word(int unsigned bits);
`ifdef VERILATOR
    logic [MaxWordBits-1:0] word = '0;
    for (int chunk = 0; chunk < bits; chunk += 32) begin
      word = (word << 32) | MaxWordBits'($urandom());
    end
    return word;
`else
    return 'x;
`endif
  endfunction

endpackage

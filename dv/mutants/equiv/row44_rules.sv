  // unit: hx_qual 1 rtl/hx_pkg.sv rtl/hx_qual_tables_pkg.sv rtl/hx_lib/hx_fifo.sv rtl/hx_lib/hx_rf_1r1w.sv rtl/hx_qr_mul.sv rtl/hx_qual_log2.sv rtl/hx_qual_err.sv rtl/hx_qual_code.sv rtl/hx_qual_report.sv rtl/hx_qual.sv

  // INPUT RULE OF THE CODE UNIT
  // row44.sv assumes this rule on the inputs of hx_qual_code. Its load is load_valid_q and its
  // diagonal is load_diag_q, written from rq = 32 t + 2 x - 15 of every column, which is odd.
  wire [7:0] diag_nonzero;
  genvar column;
  for (column = 0; column < 8; column = column + 1) begin : g_column
    assign diag_nonzero[column] = gold_load_diag_q[23*column+:23] != 23'd0;
  end

  always @* begin
    if (rst_ni && gold_load_valid_q) assert (diag_nonzero == 8'hff);
  end

// Error power of one bundle member per detection row, one member a cycle.
module hx_qual_err
  import hx_pkg::*;
#(
    localparam int unsigned RqWidth = RWidth + 5,  // R entry with 16 fraction bits
    localparam int unsigned RqEntries = MaxStreams * MaxStreams,
    localparam int unsigned SymbolWidth = 6,  // odd symbol, -31 to 31
    localparam int unsigned PowerWidth = 40  // e_re^2 + e_im^2, 24 fraction bits
) (
    input logic clk,
    input logic rst_ni,
    input logic valid_i,
    input logic [3:0] streams_i,
    input logic [MaxStreams-1:0][1:0][SymbolWidth-1:0] sym_i,  // [column][axis], I at 0
    input hx_res_t [MaxStreams-1:0][1:0] y_i,  // [row][part], real at 0
    input logic [RqEntries-1:0][RqWidth-1:0] rq_i,  // column b, field j at b*b + j
    output logic valid_o,
    output logic [MaxStreams-1:0][PowerWidth-1:0] w_o
);

  localparam int unsigned ProductWidth = RqWidth + SymbolWidth - 1;
  localparam int unsigned Terms = 2 * MaxStreams;  // y term and products of one row part
  localparam int unsigned Groups = 4;
  localparam int unsigned GroupTerms = Terms / Groups;
  localparam int unsigned GroupWidth = ProductWidth + 2;
  localparam int unsigned ErrorWidth = 34;  // E, 16 fraction bits
  localparam int unsigned RoundShift = 4;
  localparam int unsigned ScaledWidth = ErrorWidth - RoundShift;
  localparam int unsigned EWidth = 20;  // e, 12 fraction bits
  localparam int unsigned SquareWidth = 2 * EWidth - 1;
  localparam int unsigned Parts = 2;

  typedef logic signed [SymbolWidth-1:0] symbol_t;
  typedef logic signed [RqWidth-1:0] rq_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [GroupWidth-1:0] group_t;
  typedef logic signed [ErrorWidth-1:0] error_t;
  typedef logic [SquareWidth-1:0] square_t;

  localparam longint EMax = (longint'(1) << (EWidth - 1)) - 1;
  localparam logic signed [ScaledWidth-1:0] ScaledMax = ScaledWidth'(EMax);
  localparam logic signed [ScaledWidth-1:0] ScaledMin = ScaledWidth'(-EMax - 1);
  localparam square_t SquareHigh = square_t'(EMax * EMax);
  localparam square_t SquareLow = square_t'((EMax + 1) * (EMax + 1));

  // -s of an odd symbol s, whose bits above bit 0 it inverts
  function automatic symbol_t odd_negate(input logic [SymbolWidth-1:1] upper);
    return symbol_t'({~upper, 1'b1});
  endfunction

  // rq * s by radix-4 recoding of the symbol: three shifted terms of 0, +-rq or +-2rq
  function automatic product_t odd_product(input rq_t rq, input symbol_t symbol);
    logic [SymbolWidth:0] window;
    product_t base;
    product_t term;
    product_t sum;
    window = {symbol, 1'b0};
    base = product_t'(rq);
    sum = '0;
    for (int unsigned digit = 0; digit < SymbolWidth / 2; digit++) begin
      case (window[2*digit+:3])
        3'b001, 3'b010: term = base;
        3'b011: term = base <<< 1;
        3'b100: term = -(base <<< 1);
        3'b101, 3'b110: term = -base;
        default: term = '0;
      endcase
      sum = sum + (term <<< (2 * digit));
    end
    return sum;
  endfunction

  function automatic int unsigned entry_index(input int unsigned row, input int unsigned column,
                                              input int unsigned part);
    // diagonal at field 0, off-diagonal I at 2 * row + 1 and Q at 2 * row + 2
    return (row == column) ? column * column : column * column + 2 * row + 1 + part;
  endfunction

  // STAGE 1: PRODUCTS
  // Products are formed with the negated symbol where E subtracts them, so the adder trees
  // only add. Rows of e at and above the stream count see no y and no symbol, so their w
  // is zero.
  product_t [MaxStreams-1:0][Parts-1:0][Terms-1:0] term_d;

  always_comb begin
    symbol_t [MaxStreams-1:0] neg_i;
    symbol_t [MaxStreams-1:0] neg_q;
    symbol_t [MaxStreams-1:0] pos_q;
    rq_t rq_re;
    rq_t rq_im;

    for (int unsigned column = 0; column < MaxStreams; column++) begin
      if (column < 32'(streams_i)) begin
        neg_i[column] = odd_negate(sym_i[column][0][SymbolWidth-1:1]);
        neg_q[column] = odd_negate(sym_i[column][1][SymbolWidth-1:1]);
        pos_q[column] = symbol_t'(sym_i[column][1]);
      end else begin
        neg_i[column] = '0;
        neg_q[column] = '0;
        pos_q[column] = '0;
      end
    end

    term_d = '0;
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      // 32 * y + 8, the rounding constant of e riding in the zero bits
      if (row < 32'(streams_i)) begin
        term_d[row][0][0] = product_t'($signed({y_i[row][0], 5'b01000}));
        term_d[row][1][0] = product_t'($signed({y_i[row][1], 5'b01000}));
      end else begin
        term_d[row][0][0] = product_t'(8);
        term_d[row][1][0] = product_t'(8);
      end

      rq_re = rq_t'(rq_i[entry_index(row, row, 0)]);
      term_d[row][0][1] = odd_product(rq_re, neg_i[row]);
      term_d[row][1][1] = odd_product(rq_re, neg_q[row]);

      for (int unsigned column = row + 1; column < MaxStreams; column++) begin
        rq_re = rq_t'(rq_i[entry_index(row, column, 0)]);
        rq_im = rq_t'(rq_i[entry_index(row, column, 1)]);
        term_d[row][0][2*(column-row)] = odd_product(rq_re, neg_i[column]);
        term_d[row][0][2*(column-row)+1] = odd_product(rq_im, pos_q[column]);
        term_d[row][1][2*(column-row)] = odd_product(rq_re, neg_q[column]);
        term_d[row][1][2*(column-row)+1] = odd_product(rq_im, neg_i[column]);
      end
    end
  end

  logic s1_valid_q;
  product_t [MaxStreams-1:0][Parts-1:0][Terms-1:0] s1_term_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      s1_term_q <= term_d;
    end
  end

  // STAGE 2: GROUP SUMS
  group_t [MaxStreams-1:0][Parts-1:0][Groups-1:0] group_d;

  always_comb begin
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          group_d[row][part][group] =
              (group_t'(s1_term_q[row][part][GroupTerms*group])
              + group_t'(s1_term_q[row][part][GroupTerms*group+1]))
              + (group_t'(s1_term_q[row][part][GroupTerms*group+2])
              + group_t'(s1_term_q[row][part][GroupTerms*group+3]));
        end
      end
    end
  end

  logic s2_valid_q;
  group_t [MaxStreams-1:0][Parts-1:0][Groups-1:0] s2_group_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_group_q <= group_d;
    end
  end

  // STAGE 3: E + 8
  error_t [MaxStreams-1:0][Parts-1:0] error_d;

  always_comb begin
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        error_d[row][part] =
            (error_t'(s2_group_q[row][part][0]) + error_t'(s2_group_q[row][part][1]))
            + (error_t'(s2_group_q[row][part][2]) + error_t'(s2_group_q[row][part][3]));
      end
    end
  end

  logic s3_valid_q;
  error_t [MaxStreams-1:0][Parts-1:0] s3_error_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_error_q <= error_d;
    end
  end

  // STAGE 4: ROUNDING, SATURATION AND SQUARES
  // The square is taken of the low bits while the range check runs beside it, and a
  // saturated e then selects the square of its end value.
  square_t [MaxStreams-1:0][Parts-1:0] square_d;

  always_comb begin
    logic signed [ScaledWidth-1:0] scaled;
    logic signed [EWidth-1:0] error_low;
    // verilator lint_off UNUSEDSIGNAL
    // the sign bit of a square is always zero
    logic signed [2*EWidth-1:0] square_full;
    // verilator lint_on UNUSEDSIGNAL
    for (int unsigned row = 0; row < MaxStreams; row++) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        scaled = s3_error_q[row][part][ErrorWidth-1:RoundShift];
        error_low = scaled[EWidth-1:0];
        square_full = error_low * error_low;
        if (scaled > ScaledMax) begin
          square_d[row][part] = SquareHigh;
        end else if (scaled < ScaledMin) begin
          square_d[row][part] = SquareLow;
        end else begin
          square_d[row][part] = square_full[SquareWidth-1:0];
        end
      end
    end
  end

  logic s4_valid_q;
  square_t [MaxStreams-1:0][Parts-1:0] s4_square_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_square_q <= square_d;
    end
  end

  // STAGE 5: ROW POWER
  logic s5_valid_q;
  logic [MaxStreams-1:0][PowerWidth-1:0] s5_power_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      for (int unsigned row = 0; row < MaxStreams; row++) begin
        s5_power_q[row] <= PowerWidth'(s4_square_q[row][0]) + PowerWidth'(s4_square_q[row][1]);
      end
    end
  end

  assign valid_o = s5_valid_q;
  assign w_o = s5_power_q;

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  a_streams_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      valid_i |-> streams_i >= 4'd1 && streams_i <= 4'(MaxStreams))
  else $error("hx_qual_err: stream count out of range");

  for (genvar column = 0; column < MaxStreams; column++) begin : g_odd_check
    a_symbols_odd :
    assert property (@(posedge clk) disable iff (!rst_ni)
        valid_i && (column < 32'(streams_i)) |-> sym_i[column][0][0] && sym_i[column][1][0])
    else $error("hx_qual_err: even symbol in column %0d", column);
  end

  // verilator lint_on SYNCASYNCNET

endmodule

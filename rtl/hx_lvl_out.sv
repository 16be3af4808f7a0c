// Survivor record assembly and deeper residual update of a level engine.
module hx_lvl_out
  import hx_pkg::*;
  import hx_lvl_pkg::*;
#(
    parameter int unsigned Position = 0
) (
    input  logic         clk,
    input  logic         rst_ni,
    // The engine drives first, last and the sideband from the same control word.
    // verilator lint_off UNUSEDSIGNAL
    input  hx_out_ctl_t  ctl_i,
    // verilator lint_on UNUSEDSIGNAL
    // The survivor is valid by construction, so its valid bit is not read.
    // verilator lint_off UNUSEDSIGNAL
    input  hx_cand_t     cand_i,
    // verilator lint_on UNUSEDSIGNAL
    input  hx_parent_t   parent_i,  // the winner's parent, read in the cycle after the win
    input  hx_pass_t     pass_i,
    // The residual update reads the geometry, PAM size and column of the slot record.
    // verilator lint_off UNUSEDSIGNAL
    input  hx_lvl_slot_t param_i,
    // verilator lint_on UNUSEDSIGNAL
    output hx_rec_t      rec_o,
    output hx_resv_t     res_o      // two cycles after rec_o
);

  localparam int unsigned NextPosition = Position + 1;

  // HEAD RECORD
  hx_rec_t out_rec;

  always_comb begin
    out_rec = '0;
    if (ctl_i.through) begin
      out_rec.live      = parent_i.live;
      out_rec.ped       = parent_i.ped;
      out_rec.path      = parent_i.path;
      out_rec.pass_live = pass_i.pass_live;
      out_rec.pass_ped  = pass_i.pass_ped;
    end else begin
      if (ctl_i.passenger) begin
        out_rec.pass_live = pass_i.pass_live;
        out_rec.pass_ped  = pass_i.pass_ped;
      end
      for (int p = 0; p < int'(MaxLevels); p++) begin
        if (p < int'(param_i.base)) begin
          out_rec.path[p] = ctl_i.passenger ? pass_i.path[p] : '0;
        end else if (ctl_i.live) begin
          out_rec.path[p] = (p == int'(Position)) ? cand_i.sym : parent_i.path[p];
        end
      end
      if (ctl_i.live) begin
        out_rec.live = 1'b1;
        out_rec.ped  = cand_i.ped;
      end
    end
  end

  if (NextPosition < MaxLevels) begin : g_head_res
    always_comb begin
      rec_o = out_rec;
      if (ctl_i.through || (ctl_i.live && param_i.level == '0)) begin
        rec_o.res[NextPosition] = parent_i.res[NextPosition];
      end else if (ctl_i.live) begin
        rec_o.res[NextPosition] = sat_res(cand_i.next);
      end
    end
  end else begin : g_no_head_res
    assign rec_o = out_rec;
  end


  // DEEPER RESIDUALS
  // The products are formed in the cycle after the win and subtracted with
  // saturation in the next, one multiply or one add a stage.
  logic signed [SymWidth+1:0] out_value;
  hx_resv_t base_d;
  hx_next_t [MaxLevels-1:0] product_d;
  hx_resv_t base_q;
  hx_next_t [MaxLevels-1:0] product_q;
  logic update_valid_q;
  hx_resv_t res_q;

  assign out_value = (SymWidth + 2)'({cand_i.sym, 1'b0}) - (SymWidth + 2)'(param_i.pam - 6'd1);

  always_comb begin
    for (int p = 0; p < int'(MaxLevels); p++) begin
      base_d[p]    = (ctl_i.through || ctl_i.live) ? parent_i.res[p] : '0;
      product_d[p] = '0;
      if (!ctl_i.through && ctl_i.live && p > int'(Position)
          && p - int'(Position) <= int'(param_i.level)) begin
        product_d[p] = NextWidth'(param_i.rcol[p-int'(Position)] * out_value);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= ctl_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl_i.valid) begin
      base_q    <= base_d;
      product_q <= product_d;
    end
    if (update_valid_q) begin
      for (int p = 0; p < int'(MaxLevels); p++) begin
        res_q[p] <= sat_res(NextWidth'(base_q[p]) - product_q[p]);
      end
    end
  end

  assign res_o = res_q;

endmodule

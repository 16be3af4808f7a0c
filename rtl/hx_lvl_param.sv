// Per-slot copy of one engine position's level parameters.
module hx_lvl_param
  import hx_pkg::*;
  import hx_lvl_pkg::*;
#(
    parameter int unsigned Position = 0
) (
    input  logic         clk,
    input  logic         rst_ni,
    // The engines keep only their own fields of the broadcast and descriptor.
    // verilator lint_off UNUSEDSIGNAL
    input  hx_bcast_t    bcast_i,
    // verilator lint_on UNUSEDSIGNAL
    input  hx_slot_t     load_slot_i,
    output hx_lvl_slot_t load_o,
    input  hx_slot_t     emit_slot_i,
    output hx_lvl_slot_t emit_o,
    input  hx_slot_t     update_slot_i,
    output hx_lvl_slot_t update_o
);

  // GEOMETRY BY STREAM COUNT
  typedef struct packed {
    logic [2:0] member;
    logic [3:0] level;
    logic first;
    logic [3:0] base;
  } geom_t;

  function automatic geom_t geometry(input int unsigned streams);
    geom_t geom;
    int unsigned levels;
    int unsigned member;
    levels = 2 * streams;
    member = Position / levels;
    geom.member = 3'(member);
    geom.level = 4'(levels - 1 - (Position - member * levels));
    geom.first = (Position == member * levels);
    geom.base = 4'(member * levels);
    return geom;
  endfunction

  geom_t geom_table[MaxStreams+1];

  always_comb begin
    geom_table[0] = '0;
    for (int unsigned n = 1; n <= MaxStreams; n++) begin
      geom_table[n] = geometry(n);
    end
  end

  // packed, so that synthesis keeps the slot copies in flops
  hx_lvl_slot_t [NumSlots-1:0] slot_q;

  // DESCRIPTOR BEAT
  // verilator lint_off UNUSEDSIGNAL
  hx_slot_desc_t desc;
  // verilator lint_on UNUSEDSIGNAL
  geom_t desc_geom;
  logic desc_hit;

  assign desc = hx_slot_desc_t'(bcast_i.payload[$bits(hx_slot_desc_t)-1:0]);
  assign desc_geom = (desc.streams > 4'(MaxStreams)) ? '0 : geom_table[desc.streams];
  assign desc_hit = bcast_i.valid && (bcast_i.kind == BcDesc);

  // COLUMN BEAT
  // The column beat is held for one cycle, expanded into the real column in the
  // next and scaled into multiples in the one after. Rotation needs more than
  // two cycles after the last beat before any root can reach the engine.
  logic col_hit;
  logic col_valid_q;
  hx_slot_t col_slot_q;
  logic [BcastWidth-1:0] col_payload_q;
  // verilator lint_off UNUSEDSIGNAL
  logic [3:0] col_level;  // only the column, level / 2, is compared
  // verilator lint_on UNUSEDSIGNAL

  assign col_level = slot_q[bcast_i.slot].level;
  assign col_hit   = bcast_i.valid && (bcast_i.kind == BcRcol) && (bcast_i.index == col_level[3:1]);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      col_valid_q <= 1'b0;
    end else begin
      col_valid_q <= col_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (col_hit) begin
      col_slot_q    <= bcast_i.slot;
      col_payload_q <= bcast_i.payload;
    end
  end

  // REAL COLUMN
  hx_r_t col_diag;
  hx_cplx_r_t [MaxStreams-1:0] col_off;  // the top entry is never above the diagonal
  logic [3:0] level;
  hx_rr_t [MaxLevels-1:1] rcol;
  logic [RrWidth-1:0] rr;

  assign col_diag = col_payload_q[RWidth-1:0];
  assign col_off  = {{(2 * RWidth){1'b0}}, col_payload_q[BcastWidth-1:RWidth]};
  assign level    = slot_q[col_slot_q].level;

  always_comb begin
    rcol = '0;
    for (int unsigned d = 1; d < MaxLevels; d++) begin
      if (d <= 32'(level)) begin
        logic [3:0] row;
        row = level - 4'(d);
        if (row[3:1] == level[3:1]) begin
          rcol[d] = '0;
        end else begin
          unique case ({
            row[0], level[0]
          })
            2'b00, 2'b11: rcol[d] = hx_rr_t'(col_off[row[3:1]].i);
            2'b01: rcol[d] = -hx_rr_t'(col_off[row[3:1]].q);
            default: rcol[d] = hx_rr_t'(col_off[row[3:1]].q);
          endcase
        end
      end
    end
  end

  assign rr = col_diag[RWidth-1] ? '0 : col_diag[RrWidth-1:0];

  logic scale_valid_q;
  hx_slot_t scale_slot_q;
  logic [RrWidth-1:0] rr_q;
  hx_rr_t [MaxLevels-1:1] rcol_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= col_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (col_valid_q) begin
      scale_slot_q <= col_slot_q;
      rr_q         <= rr;
      rcol_q       <= rcol;
    end
  end

  // SLOT TABLE
  logic [2*RrWidth-1:0] rr_square;

  assign rr_square = rr_q * rr_q;

  always_ff @(posedge clk) begin
    if (desc_hit) begin
      slot_q[bcast_i.slot].streams      <= desc.streams;
      slot_q[bcast_i.slot].member       <= desc_geom.member;
      slot_q[bcast_i.slot].level        <= desc_geom.level;
      slot_q[bcast_i.slot].first        <= desc_geom.first;
      slot_q[bcast_i.slot].base         <= desc_geom.base;
      slot_q[bcast_i.slot].pam          <= hx_pam_size(desc.mod_det[desc_geom.level[3:1]]);
      slot_q[bcast_i.slot].k_policy     <= desc.k_policy;
      slot_q[bcast_i.slot].k_fixed      <= desc.k_fixed;
      slot_q[bcast_i.slot].chan_k       <= desc.chan_k;
      slot_q[bcast_i.slot].k_gamma_low  <= desc.k_gamma_low;
      slot_q[bcast_i.slot].k_gamma_mid  <= desc.k_gamma_mid;
      slot_q[bcast_i.slot].k_gamma_high <= desc.k_gamma_high;
      slot_q[bcast_i.slot].sic_en       <= desc.sic_en;
      slot_q[bcast_i.slot].ltv          <= desc.ltv;
      slot_q[bcast_i.slot].htv          <= desc.htv;
    end
    if (scale_valid_q) begin
      slot_q[scale_slot_q].rr    <= rr_q;
      slot_q[scale_slot_q].step  <= StepWidth'({rr_square, 3'b000});
      slot_q[scale_slot_q].rnext <= rcol_q[1];
      slot_q[scale_slot_q].rcol  <= rcol_q;
      for (int unsigned k = 1; k <= MaxMult; k++) begin
        slot_q[scale_slot_q].mult[k] <= MultWidth'(rr_q * 5'(k));
      end
    end
  end

  // READ PORTS
  assign load_o   = slot_q[load_slot_i];
  assign emit_o   = slot_q[emit_slot_i];
  assign update_o = slot_q[update_slot_i];

endmodule

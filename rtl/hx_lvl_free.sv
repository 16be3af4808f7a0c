// Bank-free count that a level engine reports to the previous one.
module hx_lvl_free
  import hx_pkg::*;
  import hx_lvl_pkg::*;
(
    input  logic           clk,
    input  logic           rst_ni,
    // arrivals
    input  logic           in_valid_i,
    input  logic           in_last_i,
    input  logic           in_next_valid_i,
    input  logic           arrive_bank_i,    // bank of the record at the input
    input  logic           in_bundle_i,      // a bundle's records are arriving
    input  logic           stage1_valid_i,
    input  logic           stage1_bank_i,
    // banks as they stand after this cycle
    input  logic     [1:0] full_i,
    input  logic           emitting_i,
    input  logic           emit_bank_i,
    input  hx_sidx_t       emit_index_i,
    // the emitting bundle
    input  logic           through_i,
    input  logic           start_i,
    input  hx_cnt_t        count_i,          // records loaded
    input  hx_cnt_t        kout_i,           // K_out as registered
    input  logic           kout_known_i,
    output hx_free_t       free_o
);

  logic arrive_bank_d;
  logic in_bundle_d;
  logic target_bank;
  hx_cnt_t total_d;
  logic total_known_d;
  hx_free_t free_d;
  hx_free_t free_q;
  hx_cnt_t remaining;

  // The count is read one cycle after it is formed, when the record that the
  // previous engine is choosing now has arrived. The previous engine starts a
  // bundle only after its last record, so an announced record is taken as the
  // last of its bundle and the next bundle as bound for the other bank.
  assign arrive_bank_d = (in_valid_i && in_last_i) ? !arrive_bank_i : arrive_bank_i;
  assign in_bundle_d = in_valid_i ? !in_last_i : in_bundle_i;
  assign target_bank = (in_next_valid_i || in_bundle_d) ? !arrive_bank_d : arrive_bank_d;

  // the count uses K_out as registered, to keep the minimum finder off this path
  assign total_known_d = through_i || (kout_known_i && !start_i);
  assign total_d = (through_i || kout_i < count_i) ? count_i : kout_i;
  assign remaining = total_d - hx_cnt_t'(emit_index_i);

  // a bank is taken from its first record's arrival, which one-record bundles make visible
  logic [1:0] loading_d;

  always_comb begin
    loading_d = '0;
    if (in_valid_i) begin
      loading_d[arrive_bank_i] = 1'b1;
    end
    if (stage1_valid_i) begin
      loading_d[stage1_bank_i] = 1'b1;
    end
    if (in_next_valid_i) begin
      loading_d[arrive_bank_d] = 1'b1;
    end
  end

  always_comb begin
    free_d = '0;
    if (full_i[target_bank] || loading_d[target_bank]) begin
      free_d = FreeUnknown;
    end else if (emitting_i && emit_bank_i == target_bank) begin
      if (!total_known_d || remaining >= hx_cnt_t'(FreeUnknown)) begin
        free_d = FreeUnknown;
      end else begin
        free_d = hx_free_t'(remaining);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= FreeUnknown;  // no bundle may start toward an engine in reset
    end else begin
      free_q <= free_d;
    end
  end

  assign free_o = free_q;

endmodule

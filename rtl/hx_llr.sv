// Max-log LLRs of every bundle member from the last engine's candidate lists.
module hx_llr
  import hx_pkg::*;
(
    input  logic        clk,
    input  logic        rst_ni,
    input  hx_bcast_t   bcast_i,
    input  logic        leaf_valid_i,
    input  logic        leaf_first_i,
    input  logic        leaf_last_i,
    // verilator lint_off UNUSEDSIGNAL
    // leaf records carry no residuals
    input  hx_rec_t     leaf_rec_i,
    // verilator lint_on UNUSEDSIGNAL
    input  hx_bnd_t     leaf_bnd_i,
    output logic        leaf_room_o,
    output logic        llr_valid_o,
    input  logic        llr_ready_i,
    output hx_llr_vec_t llr_o,
    input  logic        out_room_i,
    output logic        hard_valid_o,
    output hx_hard_t    hard_o,
    input  logic        qual_room_i,
    input  logic        la_push_i,
    input  hx_la_t      la_i,
    output logic        la_room_o
);

  localparam int unsigned Pairs = MaxStreams;
  localparam int unsigned Positions = MaxBits;  // output positions of a bundle
  localparam int unsigned Members = MaxStreams;
  localparam int unsigned DestWidth = 8;
  localparam int unsigned BytesWidth = 7;
  localparam int unsigned FactorWidth = InvSigma2Width + 8;
  localparam int unsigned TermWidth = 25;  // one level's s^2 * E
  localparam int unsigned WeightWidth = TermWidth + 4;  // sum over 16 levels
  localparam int unsigned ProductWidth = PedWidth + FactorWidth;
  localparam int unsigned BiasWidth = WeightWidth + 8;
  localparam int unsigned MetricShift = 24;
  localparam int unsigned MetricWidth = 21;  // signed, 1/16 LLR code
  localparam int unsigned MetricMax = (1 << 20) - 1;
  localparam int unsigned RoundShift = 4;
  localparam int unsigned LlrMax = 127;

  typedef logic signed [MetricWidth-1:0] metric_t;
  typedef logic [Positions-1:0] plane_t;
  typedef logic [TermWidth-1:0] term_t;
  typedef logic [WeightWidth-1:0] weight_t;

  // leaf record without the residuals
  typedef struct packed {
    logic live;
    hx_sym_t [MaxLevels-1:0] path;
    hx_ped_t ped;
    logic [MaxStreams-1:0] pass_live;
    hx_ped_t [MaxStreams-1:0] pass_ped;
  } leaf_t;

  // bundle fields that travel with the records
  typedef struct packed {
    hx_tag_t tag;
    hx_vidx_t first_index;
    logic [3:0] members;
    logic job_end;
    logic [BytesWidth-1:0] vec_bytes;
    logic [6:0] clip;
    logic prior;
    logic extrinsic;
  } meta_t;

  // COMMON
  // s^2 * round(2^24 / Es) per modulation and PAM index; the index is taken
  // modulo the PAM size
  localparam logic [4:0][23:0] EnergyRecip = {
    24'd24600, 24'd98690, 24'd399458, 24'd1677722, 24'd8388608
  };

  function automatic term_t term_entry(input int unsigned mod, input int unsigned index);
    longint pam;
    longint symbol;
    pam = longint'(2) << mod;
    symbol = 2 * (longint'(index) % pam) - (pam - 1);
    return term_t'(symbol * symbol * longint'(EnergyRecip[mod]));
  endfunction

  typedef term_t [7:0][31:0] term_table_t;

  function automatic term_table_t term_table();
    term_table_t table_value;
    for (int unsigned mod = 0; mod < 8; mod++) begin
      for (int unsigned index = 0; index < 32; index++) begin
        table_value[mod][index] = (mod < 5) ? term_entry(mod, index) : '0;
      end
    end
    return table_value;
  endfunction

  localparam term_table_t TermTable = term_table();

  // Gray label of an axis, most significant bit first in the low b bits
  function automatic logic [4:0] axis_label(input hx_sym_t index, input logic [2:0] bits);
    logic [4:0] masked;
    logic [4:0] gray;
    logic [4:0] label;
    masked = index & ~(5'h1F << bits);
    gray   = masked ^ (masked >> 1);
    label  = '0;
    case (bits)
      3'd1: label[0:0] = gray[0:0];
      3'd2: label[1:0] = {gray[0], gray[1]};
      3'd3: label[2:0] = {gray[0], gray[1], gray[2]};
      3'd4: label[3:0] = {gray[0], gray[1], gray[2], gray[3]};
      3'd5: label[4:0] = {gray[0], gray[1], gray[2], gray[3], gray[4]};
      default: label = '0;
    endcase
    return label;
  endfunction

  // INPUT REGISTER
  // The leaf record is registered before any logic because the last engine
  // drives it straight from its output register across the tree. The slot
  // entry is read in the same cycle and registered beside it.
  logic in_valid_q;
  logic in_first_q;
  logic in_last_q;
  leaf_t in_rec_q;
  hx_bnd_t in_bnd_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_last_q  <= 1'b0;
    end else begin
      in_valid_q <= leaf_valid_i;
      in_first_q <= leaf_valid_i && leaf_first_i;
      in_last_q  <= leaf_valid_i && leaf_last_i;
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_valid_i) begin
      in_rec_q.live <= leaf_rec_i.live;
      in_rec_q.path <= leaf_rec_i.path;
      in_rec_q.ped <= leaf_rec_i.ped;
      in_rec_q.pass_live <= leaf_rec_i.pass_live;
      in_rec_q.pass_ped <= leaf_rec_i.pass_ped;
      in_bnd_q <= leaf_bnd_i;
    end
  end

  // SLOT TABLE
  logic [Pairs-1:0][DestWidth-1:0] pair_dest;
  hx_mod_e [Pairs-1:0] pair_mod;
  logic [Pairs-1:0][2:0] pair_member;
  logic [Pairs-1:0] pair_valid;
  logic [BytesWidth-1:0] slot_bytes;
  logic [FactorWidth-1:0] slot_factor;
  logic [7:0] slot_scale;
  logic [6:0] slot_clip;
  logic slot_report;
  logic slot_prior;
  logic slot_extrinsic;

  hx_llr_slot u_slot (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .bcast_i      (bcast_i),
      .rd_en_i      (leaf_valid_i),
      .rd_slot_i    (leaf_bnd_i.slot),
      .pair_dest_o  (pair_dest),
      .pair_mod_o   (pair_mod),
      .pair_member_o(pair_member),
      .pair_valid_o (pair_valid),
      .vec_bytes_o  (slot_bytes),
      .factor_o     (slot_factor),
      .scale_o      (slot_scale),
      .clip_o       (slot_clip),
      .report_o     (slot_report),
      .prior_o      (slot_prior),
      .extrinsic_o  (slot_extrinsic)
  );

  // STAGE 1: LABELS, WEIGHTS AND PRODUCTS
  plane_t labels_d;
  plane_t used_d;
  plane_t [2:0] member_plane_d;
  weight_t [Members-1:0] weight_d;
  logic [Members-1:0] present_d;
  logic [Members-1:0][ProductWidth-1:0] product_d;
  meta_t meta_d;
  weight_t [Pairs-1:0] pair_term;
  weight_t [Members-1:0][Pairs-1:0] member_term;

  always_comb begin
    logic [2:0] bits;
    logic [4:0] label_i;
    logic [4:0] label_q;
    logic [9:0] block;
    logic [9:0] mask;
    logic [9:0] masked;
    term_t term_i;
    term_t term_q;
    hx_ped_t ped;

    masked = '0;
    term_i = '0;
    term_q = '0;
    ped = '0;
    present_d = '0;
    product_d = '0;
    meta_d = '0;
    labels_d = '0;
    used_d = '0;
    member_plane_d = '0;
    weight_d = '0;
    pair_term = '0;
    member_term = '0;

    // Pairs of members past the bundle's count are left in, because those
    // members never have a candidate. This keeps the member count off the
    // weight adders.
    for (int unsigned pair = 0; pair < Pairs; pair++) begin
      bits = hx_mod_bits(pair_mod[pair]);

      // the odd position of a pair is the I axis, the even one the Q axis
      label_i = axis_label(in_rec_q.path[2*pair+1], bits);
      label_q = axis_label(in_rec_q.path[2*pair], bits);
      block = (10'(label_q) << bits) | 10'(label_i);
      mask = ~(10'h3FF << {bits, 1'b0});

      if (pair_valid[pair]) begin
        masked   = block & mask;
        labels_d = labels_d | (plane_t'(masked) << pair_dest[pair]);
        used_d   = used_d | (plane_t'(mask) << pair_dest[pair]);
        for (int unsigned plane = 0; plane < 3; plane++) begin
          if (pair_member[pair][plane]) begin
            member_plane_d[plane] = member_plane_d[plane] | (plane_t'(mask) << pair_dest[pair]);
          end
        end
      end

      term_i = TermTable[pair_mod[pair]][in_rec_q.path[2*pair+1]];
      term_q = TermTable[pair_mod[pair]][in_rec_q.path[2*pair]];
      pair_term[pair] = weight_t'(term_i) + weight_t'(term_q);
      for (int unsigned member = 0; member < Members; member++) begin
        member_term[member][pair] =
            (pair_valid[pair] && (32'(pair_member[pair]) == member)) ? pair_term[pair] : '0;
      end
    end

    // balanced sum over the pairs, so the member select is followed by three adder levels
    for (int unsigned member = 0; member < Members; member++) begin
      weight_d[member] = ((member_term[member][0] + member_term[member][1])
          + (member_term[member][2] + member_term[member][3]))
          + ((member_term[member][4] + member_term[member][5])
          + (member_term[member][6] + member_term[member][7]));
    end

    for (int unsigned member = 0; member < Members; member++) begin
      if (member + 1 == 32'(in_bnd_q.members)) begin
        present_d[member] = in_rec_q.live;
        ped = in_rec_q.ped;
      end else begin
        present_d[member] = (member + 1 < 32'(in_bnd_q.members)) && in_rec_q.pass_live[member];
        ped = in_rec_q.pass_ped[member];
      end
      product_d[member] = ProductWidth'(ped) * ProductWidth'(slot_factor);
    end

    meta_d.tag = in_bnd_q.tag;
    meta_d.first_index = in_bnd_q.first_index;
    meta_d.members = in_bnd_q.members;
    meta_d.job_end = in_bnd_q.job_end;
    meta_d.vec_bytes = slot_bytes;
    meta_d.clip = slot_clip;
    meta_d.prior = slot_prior;
    meta_d.extrinsic = slot_extrinsic;
  end

  logic s1_valid_q;
  logic s1_first_q;
  logic s1_last_q;
  plane_t s1_labels_q;
  plane_t s1_used_q;
  plane_t [2:0] s1_member_plane_q;
  weight_t [Members-1:0] s1_weight_q;
  logic [Members-1:0] s1_present_q;
  logic [Members-1:0][ProductWidth-1:0] s1_product_q;
  logic [7:0] s1_scale_q;
  meta_t s1_meta_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_q;
      s1_first_q <= in_first_q;
      s1_last_q  <= in_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      s1_labels_q <= labels_d;
      s1_used_q <= used_d;
      s1_member_plane_q <= member_plane_d;
      s1_weight_q <= weight_d;
      s1_present_q <= present_d;
      s1_product_q <= product_d;
      s1_scale_q <= slot_scale;
      s1_meta_q <= meta_d;
    end
  end

  // STAGE 2: CORRECTED METRICS
  // The metric has no lower clamp. The bias is below 2^BiasWidth, so the
  // quotient stays above -2^(BiasWidth-MetricShift) and its low bits are exact.
  metric_t [Members-1:0] metric_d;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // the floor drops the low bits, which only feed the borrow
    logic signed [ProductWidth:0] difference;
    // verilator lint_on UNUSEDSIGNAL
    logic signed [ProductWidth-MetricShift:0] quotient;
    for (int unsigned member = 0; member < Members; member++) begin
      difference = $signed({1'b0, s1_product_q[member]}) -
          $signed({1'b0, ProductWidth'(BiasWidth'(s1_weight_q[member]) * BiasWidth'(s1_scale_q))});
      quotient = difference[ProductWidth:MetricShift];
      if (quotient > $signed((ProductWidth - MetricShift + 1)'(MetricMax))) begin
        metric_d[member] = MetricWidth'(MetricMax);
      end else begin
        metric_d[member] = quotient[MetricWidth-1:0];
      end
    end
  end

  logic s2_valid_q;
  logic s2_first_q;
  logic s2_last_q;
  plane_t s2_labels_q;
  plane_t s2_used_q;
  plane_t [2:0] s2_member_plane_q;
  logic [Members-1:0] s2_present_q;
  metric_t [Members-1:0] s2_metric_q;
  meta_t s2_meta_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_labels_q <= s1_labels_q;
      s2_used_q <= s1_used_q;
      s2_member_plane_q <= s1_member_plane_q;
      s2_present_q <= s1_present_q;
      s2_metric_q <= metric_d;
      s2_meta_q <= s1_meta_q;
    end
  end

  // STAGE 3: BIT MINIMA
  metric_t [Positions-1:0] min0_q;
  metric_t [Positions-1:0] min1_q;
  plane_t has0_q;
  plane_t has1_q;
  logic s3_done_q;
  meta_t s3_meta_q;
  plane_t take0;
  plane_t take1;
  plane_t update0;
  plane_t update1;
  metric_t [Positions-1:0] position_metric;
  logic [Positions-1:0][2:0] position_member;

  always_comb begin
    logic [2:0] member;
    for (int unsigned position = 0; position < Positions; position++) begin
      member = {
        s2_member_plane_q[2][position],
        s2_member_plane_q[1][position],
        s2_member_plane_q[0][position]
      };
      position_member[position] = member;
      position_metric[position] = s2_metric_q[member];
      take0[position] = s2_valid_q && s2_used_q[position] && s2_present_q[member]
          && !s2_labels_q[position];
      take1[position] = s2_valid_q && s2_used_q[position] && s2_present_q[member]
          && s2_labels_q[position];
      update0[position] = take0[position] &&
          (s2_first_q || !has0_q[position] ||
           ($signed(position_metric[position]) < $signed(min0_q[position])));
      update1[position] = take1[position] &&
          (s2_first_q || !has1_q[position] ||
           ($signed(position_metric[position]) < $signed(min1_q[position])));
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      has0_q <= '0;
      has1_q <= '0;
      s3_done_q <= 1'b0;
    end else begin
      s3_done_q <= s2_valid_q && s2_last_q;
      if (s2_valid_q && s2_first_q) begin
        has0_q <= take0;
        has1_q <= take1;
      end else begin
        has0_q <= has0_q | take0;
        has1_q <= has1_q | take1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_meta_q <= s2_meta_q;
    end
    for (int unsigned position = 0; position < Positions; position++) begin
      if (update0[position]) begin
        min0_q[position] <= position_metric[position];
      end
      if (update1[position]) begin
        min1_q[position] <= position_metric[position];
      end
    end
  end

  // A PRIORI LLRS
  // The entry of a prior bundle is read when its final record is in stage 1
  // and registered in the FIFO, so it is a flop by the time stage 4 uses it.
  hx_la_t la_entry;
  logic   la_pop;

  assign la_pop = s1_valid_q && s1_last_q && s1_meta_q.prior;

  hx_llr_prior u_prior (
      .clk   (clk),
      .rst_ni(rst_ni),
      .push_i(la_push_i),
      .la_i  (la_i),
      .room_o(la_room_o),
      .pop_i (la_pop),
      .la_o  (la_entry)
  );

  // STAGE 4: LLRS
  hx_llr_t [Positions-1:0] app_d;  // a posteriori
  hx_llr_t [Positions-1:0] llr_d;

  // M1 - M0 lies within (-2^21, 2^21), so one sign bit above the metric is
  // enough, and its magnitude fits the metric width unsigned.
  always_comb begin
    logic signed [MetricWidth:0] gap;
    logic [MetricWidth-1:0] reverse;
    logic [MetricWidth-1:0] distance;
    // verilator lint_off UNUSEDSIGNAL
    // the rounding shift drops the low bits
    logic [MetricWidth-1:0] rounded;
    // verilator lint_on UNUSEDSIGNAL
    logic [MetricWidth-RoundShift-1:0] magnitude;
    logic [6:0] clipped;
    for (int unsigned position = 0; position < Positions; position++) begin
      gap = (MetricWidth + 1)'($signed(min1_q[position])) -
          (MetricWidth + 1)'($signed(min0_q[position]));
      reverse = min0_q[position] - min1_q[position];
      distance = gap[MetricWidth] ? reverse : MetricWidth'(gap);
      rounded = distance + MetricWidth'(1 << (RoundShift - 1));
      magnitude = rounded[MetricWidth-1:RoundShift];
      clipped = (magnitude > (MetricWidth - RoundShift)'(LlrMax)) ? 7'(LlrMax) : magnitude[6:0];

      if (has0_q[position] && has1_q[position]) begin
        if (!gap[MetricWidth]) begin
          app_d[position] = hx_llr_t'({1'b0, clipped});
        end else begin
          app_d[position] = -hx_llr_t'({1'b0, clipped});
        end
      end else if (has0_q[position]) begin
        app_d[position] = hx_llr_t'({1'b0, s3_meta_q.clip});
      end else if (has1_q[position]) begin
        app_d[position] = -hx_llr_t'({1'b0, s3_meta_q.clip});
      end else begin
        app_d[position] = '0;
      end
    end
  end

  hx_llr_t [Positions-1:0] extrinsic_d;

  hx_llr_extrinsic u_extrinsic (
      .min0_i(min0_q),
      .min1_i(min1_q),
      .la_i  (la_entry),
      .llr_o (extrinsic_d)
  );

  always_comb begin
    for (int unsigned position = 0; position < Positions; position++) begin
      if (s3_meta_q.extrinsic && has0_q[position] && has1_q[position]) begin
        llr_d[position] = extrinsic_d[position];
      end else begin
        llr_d[position] = app_d[position];
      end
    end
  end

  // HARD DECISIONS
  logic [Members-1:0] hard_replace;

  hx_llr_hard u_hard (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .rec_valid_i  (in_valid_q),
      .rec_first_i  (in_first_q),
      .rec_last_i   (in_last_q),
      .path_i       (in_rec_q.path),
      .bnd_i        (in_bnd_q),
      .pair_member_i(pair_member),
      .report_i     (slot_report),
      .present_i    (s2_present_q),
      .metric_i     (s2_metric_q),
      .hard_valid_o (hard_valid_o),
      .hard_o       (hard_o),
      .replace_o    (hard_replace)
  );

  // BUNDLE BUFFERS AND EMITTER
  logic starting;

  assign starting = leaf_valid_i && leaf_first_i;

  hx_llr_emit #(
      .meta_t(meta_t)
  ) u_emit (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .start_i    (starting),
      .write_i    (s3_done_q),
      .llr_i      (llr_d),
      .meta_i     (s3_meta_q),
      .out_room_i (out_room_i),
      .qual_room_i(qual_room_i),
      .leaf_room_o(leaf_room_o),
      .llr_valid_o(llr_valid_o),
      .llr_ready_i(llr_ready_i),
      .llr_o      (llr_o)
  );

  // ASSERTIONS
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  logic   in_bundle_q;

  // label of every position in its member's hard decision so far, for the sign check
  plane_t decision_label_q;
  plane_t app_negative;
  plane_t app_positive;

  always_ff @(posedge clk) begin
    for (int unsigned position = 0; position < Positions; position++) begin
      if (hard_replace[position_member[position]]) begin
        decision_label_q[position] <= s2_labels_q[position];
      end
    end
  end

  always_comb begin
    for (int unsigned position = 0; position < Positions; position++) begin
      app_negative[position] = app_d[position][LlrWidth-1];
      app_positive[position] = !app_d[position][LlrWidth-1] && (app_d[position] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      in_bundle_q <= 1'b0;
    end else if (leaf_valid_i) begin
      in_bundle_q <= !leaf_last_i;
    end
  end

  a_records_consecutive :
  assert property (@(posedge clk) disable iff (!rst_ni) in_bundle_q |-> leaf_valid_i && !leaf_first_i)
  else $error("hx_llr: gap or restart inside a bundle");

  a_bundle_opens :
  assert property (@(posedge clk) disable iff (!rst_ni) leaf_valid_i && !in_bundle_q |-> leaf_first_i)
  else $error("hx_llr: record outside a bundle");

  a_sideband_stable :
  assert property (@(posedge clk) disable iff (!rst_ni) in_bundle_q && leaf_valid_i |-> $stable(
      leaf_bnd_i
  ))
  else $error("hx_llr: bundle sideband changed inside a bundle");

  a_members_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
      leaf_valid_i |-> leaf_bnd_i.members >= 4'd1 && leaf_bnd_i.members <= 4'(Members))
  else $error("hx_llr: member count out of range");

  a_bundle_fits :
  assert property (@(posedge clk) disable iff (!rst_ni)
      leaf_valid_i |-> 32'(leaf_bnd_i.members) * 32'(leaf_bnd_i.levels) <= MaxLevels)
  else $error("hx_llr: bundle needs more engine positions than exist");

  a_first_record_full :
  assert property (@(posedge clk) disable iff (!rst_ni)
      in_first_q |-> present_d == Members'((1 << in_bnd_q.members) - 1))
  else $error("hx_llr: a member has no candidate in record 0");

  a_hard_cycle :
  assert property (@(posedge clk) disable iff (!rst_ni)
      leaf_valid_i && leaf_last_i |-> ##4 hard_valid_o && hard_o.tag == $past(
      leaf_bnd_i.tag, 4
  ))
  else $error("hx_llr: hard decisions not handed on four cycles after the final record");

  a_hard_once :
  assert property (@(posedge clk) disable iff (!rst_ni) hard_valid_o |-> s3_done_q)
  else $error("hx_llr: hard decisions without a finished bundle");

  a_prior_sideband :
  assert property (@(posedge clk) disable iff (!rst_ni) in_valid_q |-> in_bnd_q.prior == slot_prior)
  else $error("hx_llr: bundle prior bit differs from its slot's");

  a_app_sign :
  assert property (@(posedge clk) disable iff (!rst_ni)
      s3_done_q |-> (app_negative & ~decision_label_q) == '0 && (app_positive & decision_label_q) == '0)
  else $error("hx_llr: a posteriori LLR of the sign opposite to the hard decision");

  // verilator lint_on SYNCASYNCNET

endmodule

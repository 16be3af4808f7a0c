// Job front end: packet parser, header checks, channel buffer and end-of-job queue.
module hx_front
  import hx_pkg::*;
#(
    parameter int unsigned EojDepth = 32
) (
    input  logic                   clk,
    input  logic                   rst_ni,
    input  logic     [InWidth-1:0] s_axis_tdata,
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic                   s_axis_tlast,
    input  logic                   in_en_i,
    input  hx_cfg_t  [NumSets-1:0] sets_i,
    input  logic     [NumSets-1:0] set_ok_i,
    output logic                   take_valid_o,
    output hx_set_t                take_set_o,
    output logic                   chan_valid_o,
    input  logic                   chan_ready_i,
    output hx_chan_t               chan_o,
    output logic                   vec_valid_o,
    input  logic                   vec_ready_i,
    output hx_vec_t                vec_o,
    output logic                   eoj_valid_o,
    input  logic                   eoj_ready_i,
    output hx_eoj_t                eoj_o,
    output logic                   hdr_evt_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned EojCreditWidth = $clog2(EojDepth + 1);
  localparam int unsigned BankCreditWidth = $clog2(NumBanks + 1);
  localparam int unsigned MaxField = 8;
  localparam int unsigned LlrCountWidth = $clog2(MaxBits + 1);
  localparam int unsigned ItemCountWidth = $clog2(MaxPriorBeats + 2);

  typedef enum logic [2:0] {
    PkHeader,
    PkChannel,
    PkNoise,
    PkVector,
    PkPrior,
    PkDrop
  } parse_e;

  // header beat layout
  typedef struct packed {
    logic [InWidth-1:32] reserved_high;
    hx_group_t group;
    logic reserved_15;
    hx_count_t count;
    logic [7:3] reserved_low;
    hx_set_t set;
  } header_beat_t;

  // header beat fields kept for the acceptance cycle
  typedef struct packed {
    hx_set_t set;
    hx_count_t count;
    hx_group_t group;
    logic reserved;  // a reserved bit is set
    logic last;  // TLAST came on the header
  } header_t;

  typedef hx_cplx16_t [MaxAntennas-1:0] samples_t;
  typedef samples_t [MaxStreams-1:0] hmat_t;
  typedef hx_llr_t [PriorBeatBytes-1:0] prior_beat_t;
  typedef logic [LlrCountWidth-1:0] llr_count_t;

  // BEAT ACCEPTANCE
  parse_e state_q;
  logic   alive_q;
  logic   bank_room;
  logic   eoj_room;
  logic   vec_room;
  logic   beat;
  logic   beat_last;

  always_comb begin
    unique case (state_q)
      PkHeader: s_axis_tready = alive_q && in_en_i && bank_room && eoj_room;
      PkVector: s_axis_tready = alive_q && vec_room;
      PkPrior:  s_axis_tready = alive_q && vec_room;
      default:  s_axis_tready = alive_q;
    endcase
  end

  assign beat = s_axis_tvalid && s_axis_tready;
  assign beat_last = beat && s_axis_tlast;

  header_beat_t beat_header;
  samples_t beat_samples;
  prior_beat_t beat_prior;

  assign beat_header  = s_axis_tdata;
  assign beat_samples = s_axis_tdata;
  assign beat_prior   = s_axis_tdata;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // HEADER CAPTURE
  header_t header_q;
  logic header_pending_q;
  logic [NumSets-1:0] take_arm_q;  // named set of a pending header that passes its own rules
  logic header_beat;
  logic beat_reserved;
  logic beat_plain_ok;

  assign header_beat = beat && (state_q == PkHeader);
  assign beat_reserved = (|beat_header.reserved_low) || beat_header.reserved_15
      || (|beat_header.reserved_high);
  assign beat_plain_ok = (beat_header.count != '0) && (beat_header.count <= hx_count_t'(MaxVectors))
      && !beat_reserved && !s_axis_tlast;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= '0;
      header_pending_q <= 1'b0;
      take_arm_q <= '0;
    end else begin
      header_pending_q <= header_beat;
      take_arm_q <= '0;
      if (header_beat && beat_plain_ok) begin
        take_arm_q[beat_header.set] <= 1'b1;
      end
      if (header_beat) begin
        header_q.set <= beat_header.set;
        header_q.count <= beat_header.count;
        header_q.group <= beat_header.group;
        header_q.reserved <= beat_reserved;
        header_q.last <= s_axis_tlast;
      end
    end
  end

  // HEADER CHECKS
  // The named set is checked in the cycle after the header beat, against the
  // set as it stands then. That is the cycle the reference is taken, so a
  // commit in the same cycle is refused and the job keeps the old fields.
  hx_cfg_t named;
  logic shape_bad;
  hx_status_e header_status;
  hx_job_t header_job;
  hx_tag_t tag_q;
  logic header_take;  // the pending header is accepted and takes a reference

  function automatic logic k_bad(input hx_k_t k);
    return (k == '0) || (k > hx_k_t'(MaxK));
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the shape check reads only the stream, antenna, modulation and K fields
  function automatic logic cfg_shape_bad(input hx_cfg_t cfg);
    logic bad;
    bad = (cfg.streams == '0) || (cfg.streams > 4'(MaxField))
        || (cfg.antennas < cfg.streams) || (cfg.antennas > 4'(MaxField))
        || k_bad(cfg.k_fixed) || k_bad(cfg.k_low) || k_bad(cfg.k_high) || k_bad(cfg.k_gamma_low) ||
        k_bad(cfg.k_gamma_mid) || k_bad(cfg.k_gamma_high);
    for (int s = 0; s < MaxStreams; s++) begin
      if ((4'(s) < cfg.streams) && (cfg.mod[s] > Mod1024)) begin
        bad = 1'b1;
      end
    end
    return bad;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The take pulse reaches the commit refusal and pslverr in the same cycle,
  // so it is the AND-OR of take_arm_q with set_ok_i, which hx_cfg registers
  // with every commit. The status code still comes from sets_i, and the
  // assertion a_set_ok holds the two checks equal.
  logic [NumSets-1:0] set_shape_bad;
  logic [NumSets-1:0] set_ok_live;

  always_comb begin
    for (int set = 0; set < NumSets; set++) begin
      set_shape_bad[set] = cfg_shape_bad(sets_i[set]);
      set_ok_live[set]   = sets_i[set].enable && !set_shape_bad[set];
    end
  end

  always_comb begin
    named = sets_i[header_q.set];
    shape_bad = set_shape_bad[header_q.set];

    if (!named.enable) begin
      header_status = StDisabled;
    end else if ((header_q.count == '0) || (header_q.count > hx_count_t'(MaxVectors))) begin
      header_status = StCount;
    end else if (header_q.reserved) begin
      header_status = StReserved;
    end else if (shape_bad) begin
      header_status = StShape;
    end else if (header_q.last) begin
      header_status = StShort;
    end else begin
      header_status = StOk;
    end

    header_job = '0;
    header_job.tag = tag_q;
    header_job.set = header_q.set;
    header_job.group = header_q.group;
    header_job.declared = header_q.count;
    header_job.status = header_status;
    header_job.holds_ref = (header_status == StOk);
    header_job.cfg = named;
  end

  assign header_take = |(take_arm_q & set_ok_i);
  assign take_valid_o = header_take;
  assign take_set_o = header_q.set;
  assign hdr_evt_o = header_pending_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (header_pending_q) begin
      tag_q <= tag_q + 1'b1;
    end
  end

  // CURRENT JOB
  hx_job_t job_q;
  hx_job_t job_now;
  hx_job_t job_next;
  logic rejected_now;
  logic [2:0] column_q;
  hx_count_t vcount_q;
  logic overlong_q;
  logic last_column;
  logic last_declared;
  logic prior_declared;
  hx_sigma2_t noise;

  assign job_now = header_pending_q ? header_job : job_q;
  // In the acceptance cycle a header is rejected exactly when it takes no
  // reference, so the parser and the channel bank follow the registered take
  // and the live status code travels only as data.
  assign rejected_now = header_pending_q ? !header_take : hx_rejected(job_q.status);
  assign last_column = ({1'b0, column_q} == (job_now.cfg.streams - 4'd1));
  assign last_declared = ((vcount_q + 1'b1) == job_now.declared);
  assign prior_declared = (vcount_q == job_now.declared);
  assign noise = s_axis_tdata[Sigma2Width-1:0];

  always_comb begin
    job_next = job_now;
    if (beat_last && (state_q == PkChannel) && !rejected_now) begin
      job_next.status = StShort;
    end
    if (beat && (state_q == PkNoise)) begin
      if (s_axis_tlast) begin
        job_next.status = StShort;
      end else if (noise < Sigma2Min) begin
        job_next.sigma2 = Sigma2Min;
        job_next.sigma2_clamped = 1'b1;
      end else begin
        job_next.sigma2 = noise;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
    end else begin
      job_q <= job_next;
    end
  end

  // PRIOR BEATS
  // The LLR count is taken on the noise beat, when job_q already holds the
  // header's set. bytes_left_q counts the bytes still due for the current
  // vector, so the last prior beat is the one that finds 32 or fewer left.
  localparam hx_llr_t LlrCodeLow = 8'sh80;  // read as the code above it
  localparam hx_llr_t LlrCodeFloor = 8'sh81;

  llr_count_t llr_count_q;
  llr_count_t bytes_left_q;
  logic job_prior;
  logic prior_last;
  prior_beat_t prior_clean;

  // verilator lint_off UNUSEDSIGNAL
  // the count reads only the stream and modulation fields
  function automatic llr_count_t llr_count(input hx_cfg_t cfg);
    llr_count_t count;
    count = '0;
    for (int s = 0; s < MaxStreams; s++) begin
      if (4'(s) < cfg.streams) begin
        count = count + llr_count_t'({hx_mod_bits(cfg.mod[s]), 1'b0});
      end
    end
    return count;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign job_prior  = job_q.cfg.prior;
  assign prior_last = (bytes_left_q <= llr_count_t'(PriorBeatBytes));

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_count_q  <= '0;
      bytes_left_q <= '0;
    end else if (beat) begin
      if (state_q == PkNoise) begin
        llr_count_q <= llr_count(job_q.cfg);
      end
      if (state_q == PkVector) begin
        bytes_left_q <= llr_count_q;
      end else if (state_q == PkPrior) begin
        bytes_left_q <= bytes_left_q - llr_count_t'(PriorBeatBytes);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < PriorBeatBytes; k++) begin
      if (llr_count_t'(k) >= bytes_left_q) begin
        prior_clean[k] = '0;
      end else if (beat_prior[k] == LlrCodeLow) begin
        prior_clean[k] = LlrCodeFloor;
      end else begin
        prior_clean[k] = beat_prior[k];
      end
    end
  end

  // PARSER
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PkHeader;
      column_q <= '0;
      vcount_q <= '0;
      overlong_q <= 1'b0;
    end else if (beat) begin
      unique case (state_q)
        PkHeader: begin
          column_q <= '0;
          vcount_q <= '0;
          overlong_q <= 1'b0;
          state_q <= s_axis_tlast ? PkHeader : PkChannel;
        end
        PkChannel: begin
          if (s_axis_tlast) begin
            state_q <= PkHeader;
          end else if (rejected_now) begin
            state_q <= PkDrop;
          end else if (last_column) begin
            state_q <= PkNoise;
          end else begin
            column_q <= column_q + 1'b1;
          end
        end
        PkNoise: begin
          state_q <= s_axis_tlast ? PkHeader : PkVector;
        end
        PkVector: begin
          vcount_q <= vcount_q + 1'b1;
          if (s_axis_tlast) begin
            state_q <= PkHeader;
          end else if (job_prior) begin
            state_q <= PkPrior;
          end else if (last_declared) begin
            state_q <= PkDrop;
            overlong_q <= 1'b1;
          end
        end
        PkPrior: begin
          if (s_axis_tlast) begin
            state_q <= PkHeader;
          end else if (prior_last && prior_declared) begin
            state_q <= PkDrop;
            overlong_q <= 1'b1;
          end else if (prior_last) begin
            state_q <= PkVector;
          end
        end
        PkDrop: begin
          if (s_axis_tlast) begin
            state_q <= PkHeader;
          end
        end
        default: state_q <= PkHeader;
      endcase
    end
  end

  // CHANNEL BUFFER
  hmat_t [NumBanks-1:0] bank_h_q;
  hx_job_t [NumBanks-1:0] bank_job_q;
  logic [NumBanks-1:0] bank_full_q;
  logic [BankCreditWidth-1:0] bank_credit_q;
  logic fill_bank_q;  // bank the next header claims
  logic cur_bank_q;  // bank of the packet being parsed
  logic out_bank_q;  // bank offered to QR
  logic column_write;
  logic complete;
  logic chan_take;

  assign bank_room = (bank_credit_q != '0);
  assign column_write = beat && (state_q == PkChannel) && !rejected_now;
  assign complete = (header_pending_q && !header_take) || (column_write && s_axis_tlast)
      || (beat && (state_q == PkNoise));
  assign chan_take = chan_valid_o && chan_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_full_q <= '0;
      bank_credit_q <= BankCreditWidth'(NumBanks);
      fill_bank_q <= 1'b0;
      cur_bank_q <= 1'b0;
      out_bank_q <= 1'b0;
    end else begin
      if (header_beat) begin
        fill_bank_q <= !fill_bank_q;
        cur_bank_q  <= fill_bank_q;
      end
      bank_credit_q <= bank_credit_q - BankCreditWidth'(header_beat) + BankCreditWidth'(chan_take);
      if (complete) begin
        bank_full_q[cur_bank_q] <= 1'b1;
      end
      if (chan_take) begin
        bank_full_q[out_bank_q] <= 1'b0;
        out_bank_q <= !out_bank_q;
      end
    end
  end

  // channel data and descriptors need no reset, because a bank is offered only once complete
  always_ff @(posedge clk) begin
    if (column_write) begin
      bank_h_q[cur_bank_q][column_q] <= beat_samples;
    end
    if (complete) begin
      bank_job_q[cur_bank_q] <= job_next;
    end
  end

  // Columns past the stream count, antennas past the antenna count and every
  // column of a rejected job leave as zero.
  hx_job_t out_job;

  assign out_job = bank_job_q[out_bank_q];
  assign chan_valid_o = bank_full_q[out_bank_q];

  always_comb begin
    chan_o.job = out_job;
    for (int c = 0; c < MaxStreams; c++) begin
      for (int a = 0; a < MaxAntennas; a++) begin
        if (!hx_rejected(
                out_job.status
            ) && (4'(c) < out_job.cfg.streams) && (4'(a) < out_job.cfg.antennas)) begin
          chan_o.h[c][a] = bank_h_q[out_bank_q][c][a];
        end else begin
          chan_o.h[c][a] = '0;
        end
      end
    end
  end

  // RAW VECTOR BUFFER
  // A vector beat and each of its prior beats take one entry. The last entry
  // of the item carries the item's job end.
  samples_t vector_samples;
  logic [InWidth-1:0] entry_word;
  logic entry_write;
  logic entry_prior;
  logic entry_last;
  logic entry_job_end;

  assign entry_prior = (state_q == PkPrior);
  assign entry_write = beat && ((state_q == PkVector) || entry_prior);

  always_comb begin
    for (int a = 0; a < MaxAntennas; a++) begin
      vector_samples[a] = (4'(a) < job_now.cfg.antennas) ? beat_samples[a] : '0;
    end

    if (entry_prior) begin
      entry_word = prior_clean;
      entry_last = prior_last || s_axis_tlast;
      entry_job_end = s_axis_tlast || prior_declared;
    end else begin
      entry_word = vector_samples;
      entry_last = !job_prior || s_axis_tlast;
      entry_job_end = s_axis_tlast || last_declared;
    end
  end

  hx_front_rawbuf u_rawbuf (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .wr_valid_i  (entry_write),
      .wr_ready_o  (vec_room),
      .wr_word_i   (entry_word),
      .wr_tag_i    (job_now.tag),
      .wr_job_end_i(entry_job_end),
      .wr_last_i   (entry_last),
      .wr_prior_i  (job_prior),
      .rd_valid_o  (vec_valid_o),
      .rd_ready_i  (vec_ready_i),
      .rd_data_o   (vec_o)
  );

  // entries written for the current item, for the item assertion
  logic [ItemCountWidth-1:0] item_entries_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      item_entries_q <= '0;
    end else if (entry_write) begin
      item_entries_q <= entry_last ? '0 : item_entries_q + 1'b1;
    end
  end

  // END-OF-JOB QUEUE
  // The record is pushed the cycle after the packet's last beat. By then a
  // header-only packet has passed its checks, and the next header, if any,
  // is still waiting for its own.
  logic end_q;
  hx_status_e end_status_q;
  hx_count_t end_delivered_q;
  logic end_cut_q;
  logic [EojCreditWidth-1:0] eoj_credit_q;
  hx_eoj_t eoj_in;
  logic eoj_full;
  logic eoj_empty;
  logic eoj_take;
  logic [EojCreditWidth-1:0] eoj_count;

  assign eoj_room = (eoj_credit_q != '0);
  assign eoj_take = eoj_valid_o && eoj_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= 1'b0;
      end_status_q <= StOk;
      end_delivered_q <= '0;
      end_cut_q <= 1'b0;
      eoj_credit_q <= EojCreditWidth'(EojDepth);
    end else begin
      end_q <= beat_last;
      if (beat_last) begin
        end_status_q <= StOk;
        end_delivered_q <= '0;
        end_cut_q <= 1'b0;
        if ((state_q == PkVector) && job_prior) begin
          end_status_q <= StTruncated;
          end_delivered_q <= vcount_q + 1'b1;
          end_cut_q <= 1'b1;
        end else if (state_q == PkVector) begin
          end_status_q <= last_declared ? StOk : StTruncated;
          end_delivered_q <= vcount_q + 1'b1;
        end else if (state_q == PkPrior) begin
          end_status_q <= (prior_last && prior_declared) ? StOk : StTruncated;
          end_delivered_q <= vcount_q;
          end_cut_q <= !prior_last;
        end else if ((state_q == PkDrop) && overlong_q) begin
          end_status_q <= StOverlong;
          end_delivered_q <= vcount_q;
        end
      end
      eoj_credit_q <= eoj_credit_q - EojCreditWidth'(header_beat) + EojCreditWidth'(eoj_take);
    end
  end

  always_comb begin
    eoj_in.prior_cut = end_cut_q;
    eoj_in.tag = job_now.tag;
    eoj_in.set = job_now.set;
    eoj_in.group = job_now.group;
    eoj_in.status = hx_rejected(job_now.status) ? job_now.status : end_status_q;
    eoj_in.declared = job_now.declared;
    eoj_in.delivered = end_delivered_q;
    eoj_in.holds_ref = job_now.holds_ref;
    eoj_in.sigma2_clamped = job_now.sigma2_clamped;
    // a rejected job takes no report, whatever its set asks for
    eoj_in.report = job_now.cfg.report && !hx_rejected(eoj_in.status);
  end

  hx_fifo #(
      .T(hx_eoj_t),
      .Depth(EojDepth)
  ) u_eoj (
      .clk   (clk),
      .rst_ni(rst_ni),
      .push  (end_q),
      .wdata (eoj_in),
      .full  (eoj_full),
      .pop   (eoj_take),
      .rdata (eoj_o),
      .empty (eoj_empty),
      .count (eoj_count)
  );

  assign eoj_valid_o = !eoj_empty;

  // ASSERTIONS
  a_ready_after_reset :
  assert property (@(posedge clk) !alive_q |-> !s_axis_tready)
  else $error("hx_front: s_axis_tready high before reset ended");

  a_chan_held :
  assert property (@(posedge clk) disable iff (!rst_ni) chan_valid_o && !chan_ready_i |=> chan_valid_o && $stable(
      chan_o
  ))
  else $error("hx_front: channel dropped or changed before it was taken");

  a_vec_held :
  assert property (@(posedge clk) disable iff (!rst_ni) vec_valid_o && !vec_ready_i |=> vec_valid_o && $stable(
      vec_o
  ))
  else $error("hx_front: vector dropped or changed before it was taken");

  a_eoj_held :
  assert property (@(posedge clk) disable iff (!rst_ni) eoj_valid_o && !eoj_ready_i |=> eoj_valid_o && $stable(
      eoj_o
  ))
  else $error("hx_front: end-of-job record dropped or changed before it was taken");

  a_bank_credit :
  assert property (@(posedge clk) disable iff (!rst_ni) bank_credit_q <= BankCreditWidth'(NumBanks))
  else $error("hx_front: channel bank credit out of range");

  a_complete_free_bank :
  assert property (@(posedge clk) disable iff (!rst_ni) complete |-> !bank_full_q[cur_bank_q])
  else $error("hx_front: completed a bank that was still full");

  a_eoj_credit :
  assert property (@(posedge clk) disable iff (!rst_ni) 32'(eoj_credit_q) + 32'(eoj_count) <= EojDepth)
  else $error("hx_front: end-of-job credit out of range");

  a_eoj_room :
  assert property (@(posedge clk) disable iff (!rst_ni) end_q |-> !eoj_full)
  else $error("hx_front: end-of-job queue overrun");

  a_item_entries :
  assert property (@(posedge clk) disable iff (!rst_ni)
      entry_write && entry_last && job_prior |->
      (32'(item_entries_q) <= (32'(llr_count_q) + PriorBeatBytes - 1) >> $clog2(
      PriorBeatBytes
  )) && (s_axis_tlast && !(entry_prior && prior_last) ||
         (32'(item_entries_q) == (32'(llr_count_q) + PriorBeatBytes - 1) >> $clog2(
      PriorBeatBytes
  ))))
  else $error("hx_front: prior item of the wrong length");

  a_item_plain :
  assert property (@(posedge clk) disable iff (!rst_ni) entry_write && !job_prior |-> entry_last && (item_entries_q == '0))
  else $error("hx_front: vector of a job without priors took more than one entry");

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_ni) take_valid_o |-> hdr_evt_o)
  else $error("hx_front: reference taken without a header");

  a_take_arm_onehot :
  assert property (@(posedge clk) disable iff (!rst_ni) take_arm_q != '0 |-> header_pending_q && $onehot(
      take_arm_q
  ))
  else $error("hx_front: take armed for more than one set or without a header");

  a_take_status :
  assert property (@(posedge clk) disable iff (!rst_ni) take_valid_o == (header_pending_q && (header_status == StOk)))
  else $error("hx_front: take pulse and header status disagree");

  a_set_ok :
  assert property (@(posedge clk) disable iff (!rst_ni) set_ok_i == set_ok_live)
  else $error("hx_front: set checks %b from the sets, %b registered", set_ok_live, set_ok_i);

endmodule

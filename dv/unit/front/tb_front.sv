// Testbench for the front end, configuration sets and register block together.
module tb_front;
  import hx_pkg::*;

  localparam int unsigned Seed = 32'd20261220;
  int unsigned seed;
  localparam int unsigned RandomJobs = 400;
  localparam longint unsigned TimeoutCycles = 8_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni;
  longint unsigned cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TimeoutCycles) begin
      $fatal(1, "time-out after %0d cycles", cycle);
    end
  end

  // The bench drives one time unit after the rising edge and samples on the
  // falling edge, so it never races the design's flops.
  task automatic tick();
    @(posedge clk);
    #1;
  endtask

  // DESIGN
  logic [InWidth-1:0] s_axis_tdata = '0;
  logic s_axis_tvalid = 1'b0;
  logic s_axis_tready;
  logic s_axis_tlast = 1'b0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbAddrWidth-1:0] paddr = '0;
  logic [ApbDataWidth-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [ApbDataWidth-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic in_en;
  hx_cfg_t [NumSets-1:0] sets;
  logic [NumSets-1:0] set_ok;
  logic take_valid;
  hx_set_t take_set;
  logic chan_valid;
  logic chan_ready = 1'b0;
  hx_chan_t chan;
  logic vec_valid;
  logic vec_ready = 1'b0;
  hx_vec_t vec;
  logic eoj_valid;
  logic eoj_ready = 1'b0;
  hx_eoj_t eoj;
  logic hdr_evt;
  hx_done_t done;
  logic report_evt;
  hx_done_t gen_done = '0;
  hx_done_t test_done = '0;
  logic gen_report = 1'b0;
  logic test_report = 1'b0;
  logic vec_evt = 1'b0;
  hx_stat_t stat = '0;
  hx_cfg_req_t cfg_req;
  hx_cfg_rsp_t cfg_rsp;

  assign done = test_done.valid ? test_done : gen_done;
  assign report_evt = test_report || gen_report;

  hx_front u_front (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .in_en_i      (in_en),
      .sets_i       (sets),
      .set_ok_i     (set_ok),
      .take_valid_o (take_valid),
      .take_set_o   (take_set),
      .chan_valid_o (chan_valid),
      .chan_ready_i (chan_ready),
      .chan_o       (chan),
      .vec_valid_o  (vec_valid),
      .vec_ready_i  (vec_ready),
      .vec_o        (vec),
      .eoj_valid_o  (eoj_valid),
      .eoj_ready_i  (eoj_ready),
      .eoj_o        (eoj),
      .hdr_evt_o    (hdr_evt)
  );

  hx_cfg u_cfg (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .take_valid_i(take_valid),
      .take_set_i  (take_set),
      .done_i      (done),
      .cfg_req_i   (cfg_req),
      .cfg_rsp_o   (cfg_rsp),
      .sets_o      (sets),
      .set_ok_o    (set_ok)
  );

  hx_regs u_regs (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq_o    (irq),
      .in_en_o  (in_en),
      .hdr_evt_i(hdr_evt),
      .done_i   (done),
      .report_evt_i(report_evt),
      .vec_evt_i(vec_evt),
      .stat_i   (stat),
      .cfg_req_o(cfg_req),
      .cfg_rsp_i(cfg_rsp)
  );

  // CHECKING
  int unsigned checks = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      $error("[%0d] check failed: %s", cycle, what);
      $fatal(1, "stopping at the first mismatch");
    end
  endtask

  task automatic check_eq(input logic [63:0] got, input logic [63:0] want, input string what);
    check(got === want, $sformatf("%s: got 0x%0h, want 0x%0h", what, got, want));
  endtask

  // REGISTER LAYOUT
  // Written from the register table, independently of hx_cfg.
  typedef struct {
    bit enable;
    int streams;
    int antennas;
    int k_policy;
    bit sic;
    bit report;
    bit prior;
    bit extrinsic;
    int mod[8];
    int k_fixed, k_low, k_high;
    int kg_low, kg_mid, kg_high;
    int kappa;
    int ltv, htv;
    int scale, clip;
  } set_model_t;

  function automatic set_model_t set_reset();
    set_model_t m;
    m.enable = 0;
    m.streams = 8;
    m.antennas = 8;
    m.k_policy = 0;
    m.sic = 0;
    m.report = 0;
    m.prior = 0;
    m.extrinsic = 0;
    foreach (m.mod[i]) m.mod[i] = 1;
    m.k_fixed = 10;
    m.k_low = 2;
    m.k_high = 12;
    m.kg_low = 10;
    m.kg_mid = 5;
    m.kg_high = 2;
    m.kappa = 'h0A00;
    m.ltv = 'h3000;
    m.htv = 'hC000;
    m.scale = 'h20;
    m.clip = 'h40;
    return m;
  endfunction

  function automatic logic [31:0] set_word(input set_model_t m, input int index);
    logic [31:0] w = '0;
    case (index)
      0:
      w = 32'(m.enable) | 32'(m.streams) << 4 | 32'(m.antennas) << 8 | 32'(m.k_policy) << 12
          | 32'(m.sic) << 16 | 32'(m.report) << 17 | 32'(m.prior) << 18 | 32'(m.extrinsic) << 19;
      1: for (int i = 0; i < 8; i++) w |= 32'(m.mod[i]) << (3 * i);
      2: w = 32'(m.k_fixed) | 32'(m.k_low) << 8 | 32'(m.k_high) << 16;
      3: w = 32'(m.kg_low) | 32'(m.kg_mid) << 8 | 32'(m.kg_high) << 16;
      4: w = 32'(m.kappa);
      5: w = 32'(m.ltv);
      6: w = 32'(m.htv);
      default: w = 32'(m.scale) | 32'(m.clip) << 8;
    endcase
    return w;
  endfunction

  // the set as the front end must copy it into a job descriptor
  function automatic hx_cfg_t set_struct(input set_model_t m);
    hx_cfg_t c;
    c.enable   = m.enable;
    c.streams  = 4'(m.streams);
    c.antennas = 4'(m.antennas);
    c.k_policy = hx_kpol_e'(m.k_policy);
    c.sic_en   = m.sic;
    c.report   = m.report;
    c.prior    = m.prior;
    c.extrinsic = m.extrinsic;
    for (int i = 0; i < 8; i++) c.mod[i] = hx_mod_e'(m.mod[i]);
    c.k_fixed = 5'(m.k_fixed);
    c.k_low = 5'(m.k_low);
    c.k_high = 5'(m.k_high);
    c.k_gamma_low = 5'(m.kg_low);
    c.k_gamma_mid = 5'(m.kg_mid);
    c.k_gamma_high = 5'(m.kg_high);
    c.kappa_th = 16'(m.kappa);
    c.ltv = 24'(m.ltv);
    c.htv = 24'(m.htv);
    c.llr_scale = 8'(m.scale);
    c.llr_clip = 7'(m.clip);
    return c;
  endfunction

  function automatic bit k_in_range(input int k);
    return k >= 1 && k <= 16;
  endfunction

  function automatic bit shape_ok(input set_model_t m);
    if (m.streams < 1 || m.streams > 8) return 0;
    if (m.antennas < m.streams || m.antennas > 8) return 0;
    for (int i = 0; i < m.streams; i++) if (m.mod[i] > 4) return 0;
    if (!k_in_range(m.k_fixed) || !k_in_range(m.k_low) || !k_in_range(m.k_high)) return 0;
    if (!k_in_range(m.kg_low) || !k_in_range(m.kg_mid) || !k_in_range(m.kg_high)) return 0;
    return 1;
  endfunction

  set_model_t shadow[NumSets];

  // REFERENCE MODEL
  // The header check, the noise clamp and the register layout of the
  // reference model are called for every job.
  import "DPI-C" function void model_header(
    input bit [InWidth-1:0] header,
    input bit [64*32-1:0] set_words,
    input int tag,
    output int status,
    output int holds_ref,
    output int set,
    output int declared,
    output int group,
    output bit [8*32-1:0] cfg_words
  );
  import "DPI-C" function int model_clamp(
    input  int code,
    output int clamped
  );

  function automatic bit [64*32-1:0] shadow_words();
    bit [64*32-1:0] words;
    for (int s = 0; s < NumSets; s++) begin
      for (int w = 0; w < 8; w++) words[32*(8*s+w)+:32] = set_word(shadow[s], w);
    end
    return words;
  endfunction

  // APB
  task automatic apb(input bit wr, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = wr;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    tick();
    penable = 1'b1;
    waits   = 0;
    @(negedge clk);
    while (!pready) begin
      waits++;
      @(negedge clk);
    end
    rdata = prdata;
    err   = pslverr;
    tick();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit want_err = 0);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, 4'hF, rdata, err, waits);
    check(err == want_err, $sformatf("write 0x%03h pslverr %0d, want %0d", addr, err, want_err));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit want_err = 0);
    bit err;
    int waits;
    apb(1'b0, addr, '0, 4'h0, data, err, waits);
    check(err == want_err, $sformatf("read 0x%03h pslverr %0d, want %0d", addr, err, want_err));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    apb_read(addr, data);
    check_eq(64'(data), 64'(want), $sformatf("register 0x%03h", addr));
  endtask

  task automatic commit_set(input int s, input set_model_t m, input bit want_refused = 0);
    for (int w = 0; w < 8; w++) apb_write(12'(12'h020 + 4 * w), set_word(m, w));
    apb_write(12'h01C, 32'(s), want_refused);
    if (!want_refused) shadow[s] = m;
  endtask

  // STREAM SOURCE
  // beat kinds, for the entry count and the latency probe
  typedef enum int {
    BeatOther,
    BeatVector,
    BeatPrior,
    BeatItemEnd  // vector or prior beat that completes its vector
  } beat_kind_e;

  typedef struct {
    logic [InWidth-1:0] data;
    bit last;
    beat_kind_e kind;
  } beat_t;

  beat_t beats[$];
  bit source_on = 1'b1;
  int source_rate = 100;
  longint unsigned beats_sent = 0;

  bit source_fire;
  bit in_reset;
  longint unsigned entries_sent = 0;  // vector and prior beats accepted
  longint unsigned item_end_cycle = 0;  // cycle the last completing beat was accepted
  beat_kind_e fired_kind = BeatOther;

  always @(negedge clk) begin
    source_fire = s_axis_tvalid && s_axis_tready && rst_ni;
    in_reset = !rst_ni;
    fired_kind = BeatOther;
    if (source_fire && beats.size() != 0) begin
      fired_kind = beats[0].kind;
      if (beats[0].kind != BeatOther) entries_sent++;
      if (beats[0].kind == BeatItemEnd) item_end_cycle = cycle;
    end
  end

  always @(posedge clk) begin
    #1;
    if (in_reset) begin
      if (source_on) s_axis_tvalid = 1'b0;
    end else if (source_on) begin
      automatic bit valid = s_axis_tvalid;
      if (source_fire && beats.size() != 0) begin
        void'(beats.pop_front());
        beats_sent++;
        valid = 1'b0;
      end
      if (!valid && beats.size() != 0 && ($urandom_range(99) < source_rate)) begin
        valid = 1'b1;
      end
      s_axis_tvalid = valid;
      if (beats.size() != 0) begin
        s_axis_tdata = beats[0].data;
        s_axis_tlast = beats[0].last;
      end
    end
  end

  // EXPECTED RESULTS
  // The job model below follows the packet rules of the interface
  // specification beat by beat, given the set as it stands at the header.
  hx_chan_t want_chan[$];
  hx_vec_t want_vec[$];
  hx_eoj_t want_eoj[$];
  int next_tag = 0;
  int jobs_sent = 0;

  typedef struct {
    int set;
    int count;
    int group;
    logic [InWidth-1:0] reserved;  // ORed into the header beat
    int beats;  // beats after the header; -1 means the exact length
    int extra;  // beats after the declared vectors, with the exact length
    logic [23:0] sigma2;
    int low_codes;  // percentage of prior bytes sent as -128
  } job_spec_t;

  // LLR count of a vector, from the stream and modulation fields
  function automatic int llr_count(input set_model_t m);
    int count = 0;
    for (int o = 0; o < m.streams; o++) count += 2 * (m.mod[o] + 1);
    return count;
  endfunction

  function automatic int prior_beats(input set_model_t m);
    return m.prior ? (llr_count(m) + 31) / 32 : 0;
  endfunction

  function automatic logic [InWidth-1:0] random_wide();
    logic [InWidth-1:0] w;
    for (int i = 0; i < InWidth / 32; i++) w[32*i+:32] = $urandom();
    return w;
  endfunction

  task automatic send_job(input job_spec_t spec);
    set_model_t m;
    logic [InWidth-1:0] header;
    hx_status_e status;
    bit rejected;
    int n;
    int total;
    int items;
    int position;
    int remaining;
    int llrs;
    int per_vector;
    bit cut;
    hx_chan_t c;
    hx_eoj_t e;
    beat_t b;
    logic [InWidth-1:0] noise;

    m = shadow[spec.set];
    header = '0;
    header[2:0] = 3'(spec.set);
    header[14:8] = 7'(spec.count);
    header[31:16] = 16'(spec.group);
    header |= spec.reserved;
    n = m.streams;

    // length of the packet after its header
    per_vector = 1 + (shape_ok(m) ? prior_beats(m) : 0);
    if (spec.beats >= 0) begin
      total = spec.beats;
    end else begin
      total = n + 1 + spec.count * per_vector + spec.extra;
    end

    // header rules, lowest code first
    if (!m.enable) status = StDisabled;
    else if (spec.count == 0 || spec.count > 64) status = StCount;
    else if (spec.reserved != '0) status = StReserved;
    else if (!shape_ok(m)) status = StShape;
    else if (total == 0) status = StShort;
    else status = StOk;
    rejected = (status != StOk);

    c = '0;
    c.job.tag = 8'(next_tag);
    c.job.set = 3'(spec.set);
    c.job.group = 16'(spec.group);
    c.job.declared = 7'(spec.count);
    c.job.status = status;
    c.job.holds_ref = !rejected;
    c.job.cfg = set_struct(m);

    e = '0;
    e.tag = 8'(next_tag);
    e.set = 3'(spec.set);
    e.group = 16'(spec.group);
    e.declared = 7'(spec.count);
    e.status = status;
    e.holds_ref = !rejected;

    // the reference model must agree on the header and the copied set
    begin
      int model_status;
      int model_ref;
      int model_set;
      int model_declared;
      int model_group;
      bit [8*32-1:0] model_cfg;
      model_header(header, shadow_words(), next_tag, model_status, model_ref, model_set,
                   model_declared, model_group, model_cfg);
      if (model_status == int'(StOk) && total == 0) begin
        model_status = int'(StShort);
        model_ref = 0;
      end
      check(model_status == int'(status), $sformatf(
            "model header status %0d, bench %0d", model_status, status));
      check(model_ref == int'(!rejected), "model reference");
      check(model_set == spec.set && model_declared == spec.count && model_group == spec.group,
            "model header fields");
      for (int w = 0; w < 8; w++) begin
        check(model_cfg[32*w+:32] == set_word(m, w), $sformatf("model set word %0d", w));
      end
    end

    b.data = header;
    b.last = (total == 0);
    b.kind = BeatOther;
    beats.push_back(b);

    // channel and noise beats
    for (int i = 0; i < total && i < n + 1; i++) begin
      b.data = random_wide();
      b.last = (i == total - 1);
      b.kind = BeatOther;
      if (i == n) begin
        b.data[23:0] = spec.sigma2;
        noise = b.data;
      end
      beats.push_back(b);
      if (!rejected && i < n) begin
        for (int a = 0; a < m.antennas; a++) c.h[i][a] = b.data[32*a+:32];
      end
    end
    if (!rejected && total < n + 2) begin
      c.job.status = StShort;
      e.status = StShort;
      c.h = '0;
    end else if (!rejected) begin
      int model_clamped;
      int model_sigma2;
      if (noise[23:0] < 24'd16) begin
        c.job.sigma2 = 24'd16;
        c.job.sigma2_clamped = 1'b1;
      end else begin
        c.job.sigma2 = noise[23:0];
      end
      e.sigma2_clamped = c.job.sigma2_clamped;
      model_sigma2 = model_clamp(int'(noise[23:0]), model_clamped);
      check(model_sigma2 == int'(c.job.sigma2) && model_clamped == int'(c.job.sigma2_clamped),
            "model noise clamp");
    end

    // vector beats, each followed by its prior beats in a prior job
    remaining = total - (n + 1);
    llrs = llr_count(m);
    position = 0;
    items = 0;
    cut = 0;
    while (!rejected && position < remaining && items < spec.count) begin
      hx_vec_t y;
      y = '0;
      b.data = random_wide();
      b.last = (position == remaining - 1);
      b.kind = (per_vector == 1) ? BeatItemEnd : BeatVector;
      beats.push_back(b);
      for (int a = 0; a < m.antennas; a++) y.y[a] = b.data[32*a+:32];
      y.tag = 8'(next_tag);
      y.prior = m.prior;
      position++;
      for (int j = 0; j < per_vector - 1; j++) begin
        if (position == remaining) begin
          cut = 1;
          break;
        end
        b.data = random_wide();
        for (int k = 0; k < 32; k++) begin
          if ($urandom_range(99) < spec.low_codes) b.data[8*k+:8] = 8'h80;
          if (32 * j + k < llrs) begin
            y.la[32*j+k] = (b.data[8*k+:8] == 8'h80) ? 8'h81 : b.data[8*k+:8];
          end
        end
        b.last = (position == remaining - 1);
        b.kind = (j == per_vector - 2) ? BeatItemEnd : BeatPrior;
        beats.push_back(b);
        position++;
      end
      y.job_end = (position == remaining) || (items == spec.count - 1);
      want_vec.push_back(y);
      items++;
    end
    // beats after the declared vectors, or every beat of a rejected job
    for (int i = position; i < remaining; i++) begin
      b.data = random_wide();
      b.last = (i == remaining - 1);
      b.kind = BeatOther;
      beats.push_back(b);
    end
    if (!rejected && remaining > 0) begin
      e.delivered = 7'(items);
      if (cut) begin
        e.status = StTruncated;
        e.prior_cut = 1'b1;
      end else if (items < spec.count) begin
        e.status = StTruncated;
      end else if (position < remaining) begin
        e.status = StOverlong;
      end
    end

    // only an accepted job takes a report, whatever its set asks for
    e.report = m.report && (e.status < StDisabled);

    want_chan.push_back(c);
    want_eoj.push_back(e);
    next_tag = (next_tag + 1) % 256;
    jobs_sent++;
  endtask

  function automatic job_spec_t good_job(input int set, input int count);
    job_spec_t spec;
    spec.set = set;
    spec.count = count;
    spec.group = $urandom_range(32'hFFFF);
    spec.reserved = '0;
    spec.beats = -1;
    spec.extra = 0;
    spec.sigma2 = 24'($urandom_range(24'hFFFFFF, 16));
    spec.low_codes = 10;
    return spec;
  endfunction

  // SINKS
  int chan_rate = 100;
  int vec_rate = 100;
  int eoj_rate = 100;
  longint unsigned chans_seen = 0;
  longint unsigned vecs_seen = 0;
  longint unsigned eojs_seen = 0;
  bit auto_done = 1'b1;
  hx_eoj_t held_eoj[$];

  longint unsigned headers_seen = 0;

  always @(negedge clk) begin
    if (rst_ni) begin
      if (hdr_evt) headers_seen++;
      if (chan_valid && chan_ready) begin
        check(want_chan.size() != 0, "channel with none expected");
        check(chan == want_chan[0], $sformatf(
              "channel of tag %0d\n got  %p\n want %p", chan.job.tag, chan.job, want_chan[0].job));
        void'(want_chan.pop_front());
        chans_seen++;
      end
      if (vec_valid && vec_ready) begin
        check(want_vec.size() != 0, "vector with none expected");
        check(vec == want_vec[0], $sformatf(
              "vector %0d of tag %0d: got tag %0d end %0b prior %0b, want end %0b prior %0b\n got  la %h\n want la %h\n samples %0s",
              vecs_seen,
              want_vec[0].tag,
              vec.tag,
              vec.job_end,
              vec.prior,
              want_vec[0].job_end,
              want_vec[0].prior,
              vec.la,
              want_vec[0].la,
              (vec.y == want_vec[0].y) ? "match" : "differ"
              ));
        void'(want_vec.pop_front());
        vecs_seen++;
      end
      if (eoj_valid && eoj_ready) begin
        check(want_eoj.size() != 0, "end-of-job record with none expected");
        check(eoj == want_eoj[0], $sformatf(
              "end-of-job record\n got  %p\n want %p", eoj, want_eoj[0]));
        void'(want_eoj.pop_front());
        held_eoj.push_back(eoj);
        eojs_seen++;
      end
    end
  end

  always @(posedge clk) begin
    #1;
    chan_ready = ($urandom_range(99) < chan_rate);
    vec_ready  = ($urandom_range(99) < vec_rate);
    eoj_ready  = ($urandom_range(99) < eoj_rate);
  end

  // Done pulses stand in for the output formatter's status beats. Tests that
  // place a done pulse themselves turn the generator off first.
  bit auto_done_seen = 1'b1;

  always @(negedge clk) auto_done_seen = auto_done && rst_ni;

  // A report job's report beat follows its status beat in a later cycle, never in the cycle of
  // a status beat.
  int reports_due = 0;

  always @(posedge clk) begin
    #1;
    gen_done = '0;
    gen_report = 1'b0;
    if (auto_done_seen && held_eoj.size() != 0 && $urandom_range(3) == 0) begin
      gen_done.valid = 1'b1;
      gen_done.eoj   = held_eoj.pop_front();
      if (gen_done.eoj.report) reports_due++;
    end else if (auto_done_seen && reports_due != 0 && $urandom_range(2) == 0) begin
      gen_report = 1'b1;
      reports_due--;
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) tick();
  endtask

  task automatic drain();
    int guard = 0;
    while ((beats.size() != 0 || want_chan.size() != 0 || want_vec.size() != 0
            || want_eoj.size() != 0 || (auto_done && (held_eoj.size() != 0 || reports_due != 0)))
           && guard < 200000) begin
      tick();
      guard++;
    end
    check(guard < 200000, $sformatf(
          "drain: %0d beats, %0d channels, %0d vectors, %0d records left",
          beats.size(),
          want_chan.size(),
          want_vec.size(),
          want_eoj.size()
          ));
    wait_cycles(4);
  endtask

  task automatic do_reset(input int cycles, input bit release_at_end = 1'b1);
    rst_ni = 1'b0;
    tick();
    beats.delete();
    want_chan.delete();
    want_vec.delete();
    want_eoj.delete();
    held_eoj.delete();
    reports_due = 0;
    next_tag = 0;
    foreach (shadow[s]) shadow[s] = set_reset();
    repeat (cycles) begin
      @(negedge clk);
      check(!s_axis_tready && !pready && !irq, "outputs quiet in reset");
      tick();
    end
    if (release_at_end) rst_ni = 1'b1;
  endtask

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegIrqStatus = 12'h00C;
  localparam logic [11:0] RegIrqEnable = 12'h010;
  localparam logic [11:0] RegSetLock = 12'h014;
  localparam logic [11:0] RegRefused = 12'h018;
  localparam logic [11:0] RegCommit = 12'h01C;
  localparam logic [11:0] RegJobs = 12'h040;
  localparam logic [11:0] RegVectors = 12'h044;
  localparam logic [11:0] RegErrors = 12'h048;
  localparam logic [11:0] RegNodesLo = 12'h04C;
  localparam logic [11:0] RegNodesHi = 12'h050;
  localparam logic [11:0] RegKsumLo = 12'h054;
  localparam logic [11:0] RegKsumHi = 12'h058;
  localparam logic [11:0] RegKdec = 12'h05C;
  localparam logic [11:0] RegLogStatus = 12'h060;
  localparam logic [11:0] RegLogPop = 12'h064;

  // RESET AND FIRST ACCESS
  // The setup phase is placed in the last reset cycle, so the access phase
  // is the first cycle after reset and must wait.
  task automatic reset_with_access(input logic [11:0] addr, output logic [31:0] data,
                                   output int waits);
    bit err;
    do_reset(3, 1'b0);
    fork
      apb(1'b0, addr, '0, 4'h0, data, err, waits);
      begin
        tick();
        rst_ni = 1'b1;
        @(negedge clk);
        check(!s_axis_tready, "s_axis_tready low in the first cycle after reset");
        check(!pready, "pready low in the first cycle after reset");
      end
    join
    check(waits >= 1, "access in the first cycle after reset waited");
    check(!err, "access in the first cycle after reset completed without error");
  endtask

  task automatic test_first_access();
    logic [31:0] data;
    int waits;
    reset_with_access(RegId, data, waits);
    check_eq(64'(data), 64'h48580102, "identifier read in the first cycle after reset");
    $display("first access after reset: %0d wait cycles", waits);
  endtask

  // REGISTER RESET VALUES AND ACCESS TYPES
  task automatic test_register_map();
    logic [31:0] data;
    bit err;
    int waits;
    set_model_t r = set_reset();
    logic [11:0] unmapped[5] = '{12'h068, 12'h0FC, 12'h200, 12'hFFC, 12'h080};
    logic [11:0] read_only[9] = '{
        RegId,
        RegStatus,
        RegSetLock,
        RegJobs,
        RegNodesHi,
        RegLogStatus,
        RegLogPop,
        12'h100,
        12'h1FC
    };

    read_expect(RegId, 32'h48580102);
    read_expect(RegCtrl, 32'h1);
    read_expect(RegStatus, 32'h0);
    read_expect(RegIrqStatus, 32'h0);
    read_expect(RegIrqEnable, 32'h0);
    read_expect(RegSetLock, 32'h0);
    read_expect(RegRefused, 32'h0);
    read_expect(RegCommit, 32'h0);
    for (int w = 0; w < 8; w++) read_expect(12'(12'h020 + 4 * w), set_word(r, w));
    check_eq(64'(set_word(r, 0)), 64'h880, "reset shape word");
    check_eq(64'(set_word(r, 1)), 64'h249249, "reset modulation word");
    check_eq(64'(set_word(r, 2)), 64'h000C020A, "reset K word");
    check_eq(64'(set_word(r, 3)), 64'h0002050A, "reset K gamma word");
    check_eq(64'(set_word(r, 7)), 64'h4020, "reset LLR word");
    for (int a = 32'(RegJobs); a <= 32'(RegLogPop); a += 4) read_expect(12'(a), 32'h0);
    for (int s = 0; s < 8; s++) begin
      for (int w = 0; w < 8; w++) read_expect(12'(32'h100 + 32 * s + 4 * w), set_word(r, w));
    end

    // unmapped reads return zero with an error
    foreach (unmapped[i]) begin
      automatic logic [11:0] a = unmapped[i];
      apb_read(a, data, 1'b1);
      check_eq(64'(data), 0, "unmapped read data");
      apb_write(a, 32'hFFFF_FFFF, 1'b1);
    end

    // writes to read-only registers fail and change nothing
    foreach (read_only[i]) begin
      automatic logic [11:0] a = read_only[i];
      logic [31:0] previous;
      apb_read(a, previous);
      apb_write(a, 32'hFFFF_FFFF, 1'b1);
      read_expect(a, previous);
    end

    // partial strobes fail and change nothing
    apb(1'b1, RegIrqEnable, 32'hF, 4'b0111, data, err, waits);
    check(err, "partial strobe refused");
    read_expect(RegIrqEnable, 32'h0);
    apb(1'b1, 12'h020, 32'h1, 4'b1110, data, err, waits);
    check(err, "partial strobe on staging refused");
    read_expect(12'h020, set_word(r, 0));

    // RW fields keep what was written, unused bits read zero; pprot is ignored
    pprot = 3'b111;
    apb_write(RegIrqEnable, 32'hFFFF_FFFF);
    read_expect(RegIrqEnable, 32'hF);
    apb_write(RegIrqEnable, 32'h0);
    pprot = 3'b000;
    apb_write(RegCtrl, 32'hFFFF_FFFE);
    read_expect(RegCtrl, 32'h0);
    apb_write(RegCtrl, 32'h1);
    read_expect(RegCtrl, 32'h1);
    apb_write(12'h020, 32'hFFFF_FFFF);
    read_expect(12'h020, 32'h000F_3FF1);
    apb_write(12'h024, 32'hFFFF_FFFF);
    read_expect(12'h024, 32'h00FF_FFFF);
    apb_write(12'h028, 32'hFFFF_FFFF);
    read_expect(12'h028, 32'h001F_1F1F);
    apb_write(12'h02C, 32'hFFFF_FFFF);
    read_expect(12'h02C, 32'h001F_1F1F);
    apb_write(12'h030, 32'hFFFF_FFFF);
    read_expect(12'h030, 32'h0000_FFFF);
    apb_write(12'h034, 32'hFFFF_FFFF);
    read_expect(12'h034, 32'h00FF_FFFF);
    apb_write(12'h038, 32'hFFFF_FFFF);
    read_expect(12'h038, 32'h00FF_FFFF);
    apb_write(12'h03C, 32'hFFFF_FFFF);
    read_expect(12'h03C, 32'h0000_7FFF);
    for (int w = 0; w < 8; w++) apb_write(12'(12'h020 + 4 * w), set_word(r, w));
    for (int w = 0; w < 8; w++) read_expect(12'(12'h020 + 4 * w), set_word(r, w));

    // W1C registers with nothing pending stay zero
    apb_write(RegIrqStatus, 32'hF);
    apb_write(RegRefused, 32'hFF);
    read_expect(RegIrqStatus, 0);
    read_expect(RegRefused, 0);
    $display("register map: reset values and access types checked");
  endtask

  // SETS USED BY THE TRAFFIC TESTS
  task automatic configure_sets();
    set_model_t m;
    // 0: 8x8 16-QAM
    m = set_reset();
    m.enable = 1;
    commit_set(0, m);
    // 1: 4x4 mixed modulations, gamma K
    m = set_reset();
    m.enable = 1;
    m.streams = 4;
    m.antennas = 4;
    m.mod = '{0, 1, 2, 3, 4, 7, 7, 7};
    m.k_policy = 2;
    commit_set(1, m);
    // 2: 1x2 QPSK
    m = set_reset();
    m.enable = 1;
    m.streams = 1;
    m.antennas = 2;
    m.mod = '{0, 0, 0, 0, 0, 0, 0, 0};
    commit_set(2, m);
    // 3: disabled 2x2 that asks for a report
    m = set_reset();
    m.streams = 2;
    m.antennas = 2;
    m.report = 1;
    commit_set(3, m);
    // 4: no streams
    m = set_reset();
    m.enable = 1;
    m.streams = 0;
    commit_set(4, m);
    // 5: fewer antennas than streams
    m = set_reset();
    m.enable = 1;
    m.streams = 3;
    m.antennas = 2;
    commit_set(5, m);
    // 6: bad modulation on a used stream, with a report asked for
    m = set_reset();
    m.enable = 1;
    m.streams = 3;
    m.antennas = 5;
    m.mod = '{1, 1, 5, 1, 1, 1, 1, 1};
    m.report = 1;
    commit_set(6, m);
    // 7: K above 16
    m = set_reset();
    m.enable = 1;
    m.streams = 2;
    m.antennas = 3;
    m.kg_mid = 17;
    commit_set(7, m);
    for (int s = 0; s < 8; s++) begin
      for (int w = 0; w < 8; w++)
      read_expect(12'(32'h100 + 32 * s + 4 * w), set_word(shadow[s], w));
    end
    $display("configuration sets committed and read back");
  endtask

  // EVERY HEADER CODE AND TLAST POSITION
  task automatic test_header_codes();
    job_spec_t spec;
    int reserved_bits[6] = '{3, 7, 15, 32, 100, 255};
    logic [23:0] noise_codes[6] = '{0, 1, 15, 16, 17, 24'hFFFFFF};

    send_job(good_job(0, 4));
    send_job(good_job(1, 16));
    send_job(good_job(2, 64));

    // DISABLED, and DISABLED over every later rule
    send_job(good_job(3, 2));
    spec = good_job(3, 0);
    spec.reserved[200] = 1'b1;
    send_job(spec);

    // COUNT
    send_job(good_job(0, 0));
    send_job(good_job(0, 65));
    send_job(good_job(0, 127));
    spec = good_job(4, 0);
    spec.reserved[3] = 1'b1;
    send_job(spec);

    // RESERVED at each reserved range, and over SHAPE
    foreach (reserved_bits[i]) begin
      spec = good_job(0, 1);
      spec.reserved[reserved_bits[i]] = 1'b1;
      send_job(spec);
    end
    spec = good_job(5, 1);
    spec.reserved[15] = 1'b1;
    send_job(spec);

    // SHAPE
    send_job(good_job(4, 3));
    send_job(good_job(5, 3));
    send_job(good_job(6, 3));
    send_job(good_job(7, 3));

    // SHAPE from each K field alone, on set 7, which no accepted job holds
    for (int field = 0; field < 6; field++) begin
      set_model_t bad_k;
      drain();
      bad_k = set_reset();
      bad_k.enable = 1;
      bad_k.streams = 2;
      bad_k.antennas = 3;
      case (field)
        0: bad_k.k_fixed = 0;
        1: bad_k.k_low = 17;
        2: bad_k.k_high = 0;
        3: bad_k.kg_low = 31;
        4: bad_k.kg_mid = 0;
        default: bad_k.kg_high = 17;
      endcase
      commit_set(7, bad_k);
      send_job(good_job(7, 3));
    end
    drain();
    begin
      set_model_t k_above;
      k_above = set_reset();
      k_above.enable = 1;
      k_above.streams = 2;
      k_above.antennas = 3;
      k_above.kg_mid = 17;
      commit_set(7, k_above);
    end

    // SHORT on the header, and a header error over SHORT
    spec = good_job(0, 3);
    spec.beats = 0;
    send_job(spec);
    spec = good_job(0, 0);
    spec.beats = 0;
    send_job(spec);
    spec = good_job(6, 3);
    spec.beats = 0;
    send_job(spec);

    // SHORT on each channel beat and on the noise beat
    for (int c = 1; c <= 9; c++) begin
      spec = good_job(0, 3);
      spec.beats = c;
      send_job(spec);
    end
    spec = good_job(2, 3);
    spec.beats = 1;
    send_job(spec);
    spec = good_job(2, 3);
    spec.beats = 2;
    send_job(spec);

    // TRUNCATED and OVERLONG
    spec = good_job(0, 5);
    spec.beats = 8 + 1 + 2;
    send_job(spec);
    spec = good_job(1, 64);
    spec.beats = 4 + 1 + 1;
    send_job(spec);
    spec = good_job(2, 3);
    spec.extra = 3;
    send_job(spec);
    spec = good_job(1, 1);
    spec.extra = 1;
    send_job(spec);
    spec = good_job(2, 64);
    spec.extra = 70;
    send_job(spec);

    // noise clamp around the minimum code, high noise bits ignored
    foreach (noise_codes[i]) begin
      spec = good_job(2, 2);
      spec.sigma2 = noise_codes[i];
      send_job(spec);
    end

    drain();
    $display("header codes and TLAST positions: %0d jobs checked", jobs_sent);
  endtask

  // RANDOM TRAFFIC WITH BACKPRESSURE
  task automatic test_random_traffic();
    job_spec_t spec;
    int kind;
    source_rate = 70;
    chan_rate = 60;
    vec_rate = 50;
    eoj_rate = 40;
    for (int j = 0; j < RandomJobs; j++) begin
      spec = good_job($urandom_range(7), $urandom_range(64, 1));
      kind = $urandom_range(99);
      if (kind < 5) spec.count = $urandom_range(127, 65);
      else if (kind < 8) spec.reserved[$urandom_range(255, 32)] = 1'b1;
      else if (kind < 16) spec.beats = $urandom_range(10);
      else if (kind < 24) spec.extra = $urandom_range(5, 1);
      else if (kind < 30) spec.sigma2 = 24'($urandom_range(16));
      send_job(spec);
      while (beats.size() > 200) tick();
      if (j % 50 == 25) begin
        chan_rate = $urandom_range(100, 5);
        vec_rate  = $urandom_range(100, 5);
        eoj_rate  = $urandom_range(100, 5);
      end
    end
    drain();
    read_expect(RegStatus, 32'h0);
    source_rate = 100;
    chan_rate = 100;
    vec_rate = 100;
    eoj_rate = 100;
    $display("random traffic: %0d jobs in all, %0d vectors, cycle %0d", jobs_sent, vecs_seen,
             cycle);
  endtask

  // RAW VECTOR BUFFER FULL, WRAP AND FULL-RATE READS
  task automatic test_raw_buffer();
    longint unsigned start;
    longint unsigned taken;
    longint unsigned first;
    int streak;
    int best;
    vec_rate = 0;
    for (int j = 0; j < 10; j++) send_job(good_job(2, 64));

    // fill: 512 entries plus the three output entries
    wait_cycles(1500);
    check(beats.size() != 0, "input stalled on a full buffer");
    start = beats_sent;
    wait_cycles(200);
    check(beats_sent == start, "no beat accepted while the buffer is full");
    check(!s_axis_tready, "s_axis_tready low while the buffer is full");
    check(vecs_seen + 64'(want_vec.size()) >= 512, "buffer held 512 vectors");

    // drain at full rate: one vector every cycle once the first arrives
    vec_rate = 100;
    first = vecs_seen;
    tick();
    tick();
    streak = 0;
    best   = 0;
    for (int i = 0; i < 600; i++) begin
      @(negedge clk);
      if (vec_valid && vec_ready) begin
        streak++;
        if (streak > best) best = streak;
      end else begin
        streak = 0;
      end
    end
    check(best >= 500, $sformatf("full-rate read streak %0d, want at least 500", best));
    drain();

    // sustained streaming with both pointers moving: bank conflicts cost the write only
    start = cycle;
    taken = beats_sent;
    for (int j = 0; j < 12; j++) send_job(good_job(2, 64));
    drain();
    $display("raw buffer: read streak %0d, streaming %0d beats in %0d cycles", best,
             beats_sent - taken, cycle - start);
    check((beats_sent - taken) * 100 >= (cycle - start - 40) * 90,
          "streaming input at 90% of a beat a cycle or better");
  endtask

  // CHANNEL BUFFER DOUBLE-BUFFERING
  task automatic test_channel_banks();
    int headers;
    chan_rate = 0;
    headers   = 0;
    for (int j = 0; j < 4; j++) send_job(good_job(1, 2));
    fork
      begin
        repeat (300) begin
          @(negedge clk);
          if (hdr_evt) headers++;
        end
      end
    join
    check(headers == 2, $sformatf("two headers accepted with both banks full, saw %0d", headers));
    check(!s_axis_tready && s_axis_tvalid, "third header held");
    check(chan_valid, "complete channel offered");
    chan_rate = 100;
    @(negedge clk);
    chan_rate = 0;
    wait_cycles(30);
    check(chans_seen > 0, "one channel taken");
    chan_rate = 100;
    drain();
    $display("channel banks: two complete channels held, third header waited");
  endtask

  // COMMIT, REFUSAL AND THE REQUESTS THAT MEET
  task automatic test_commit();
    set_model_t m;
    set_model_t old;
    logic [31:0] data;
    bit err;
    int waits;
    hx_eoj_t job;

    auto_done = 1'b0;
    apb_write(RegIrqEnable, 32'hF);

    // a referenced set refuses its commit
    send_job(good_job(1, 3));
    drain();
    check(held_eoj.size() == 1, "one job outstanding");
    read_expect(RegSetLock, 32'h02);
    read_expect(RegStatus, 32'h0000_0101);
    m = shadow[1];
    m.kappa = 'h1234;
    commit_set(1, m, 1'b1);
    read_expect(RegRefused, 32'h02);
    read_expect(12'h100 + 32 * 1 + 16, 32'h0A00);
    apb_read(RegIrqStatus, data);
    check(data[1], "REFUSED interrupt source raised");
    check(irq, "interrupt asserted");

    // another set commits while set 1 is referenced
    m = shadow[0];
    m.scale = 'h31;
    commit_set(0, m);
    read_expect(12'h100 + 28, set_word(m, 7));

    // commit in the same cycle as the release: refused
    job = held_eoj.pop_front();
    m = shadow[1];
    m.kappa = 'h1234;
    for (int w = 0; w < 8; w++) apb_write(12'(12'h020 + 4 * w), set_word(m, w));
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegCommit;
    pwdata = 32'd1;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    test_done.valid = 1'b1;
    test_done.eoj = job;
    @(negedge clk);
    check(pready && pslverr, "commit meeting the last release refused");
    tick();
    psel = 1'b0;
    penable = 1'b0;
    test_done = '0;
    tick();
    read_expect(RegSetLock, 32'h0);
    read_expect(RegStatus, 32'h0);
    read_expect(12'h100 + 32 * 1 + 16, 32'h0A00);

    // free set commits
    apb_write(RegCommit, 32'd1);
    shadow[1] = m;
    read_expect(12'h100 + 32 * 1 + 16, 32'h1234);

    // commit meeting the header that takes the set: the header wins
    old = shadow[2];
    m = shadow[2];
    m.clip = 'h11;
    for (int w = 0; w < 8; w++) apb_write(12'(12'h020 + 4 * w), set_word(m, w));
    source_on = 1'b0;
    send_job(good_job(2, 1));
    // setup phase with the header beat, access phase in the header's check cycle
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegCommit;
    pwdata = 32'd2;
    pstrb = 4'hF;
    s_axis_tvalid = 1'b1;
    s_axis_tdata = beats[0].data;
    s_axis_tlast = beats[0].last;
    @(negedge clk);
    check(s_axis_tready, "header beat taken");
    tick();
    void'(beats.pop_front());
    beats_sent++;
    s_axis_tvalid = 1'b0;
    penable = 1'b1;
    @(negedge clk);
    check(take_valid && take_set == 3'd2, "reference taken in the access cycle");
    check(pready && pslverr, "commit meeting the header refused");
    tick();
    psel = 1'b0;
    penable = 1'b0;
    source_on = 1'b1;
    drain();
    read_expect(12'h100 + 32 * 2 + 28, set_word(old, 7));
    read_expect(RegRefused, 32'h06);
    read_expect(RegSetLock, 32'h04);

    // release and commit
    test_done.valid = 1'b1;
    test_done.eoj   = held_eoj.pop_front();
    tick();
    test_done = '0;
    tick();
    apb_write(RegCommit, 32'd2);
    shadow[2] = m;
    read_expect(12'h100 + 32 * 2 + 28, set_word(m, 7));

    // a rejected header takes no reference
    send_job(good_job(3, 1));
    drain();
    read_expect(RegSetLock, 32'h0);
    test_done.valid = 1'b1;
    test_done.eoj   = held_eoj.pop_front();
    tick();
    test_done = '0;

    // W1C of REFUSED and IRQ_STATUS
    apb_write(RegRefused, 32'h02);
    read_expect(RegRefused, 32'h04);
    apb_write(RegRefused, 32'hFF);
    read_expect(RegRefused, 32'h00);
    apb_write(RegIrqStatus, 32'hF);
    read_expect(RegIrqStatus, 32'h0);
    tick();
    check(!irq, "interrupt low once cleared");
    auto_done = 1'b1;
    $display("commit, refusal and same-cycle meetings checked");
  endtask

  // COMMIT NEXT TO A HEADER
  // A commit that completes in the cycle a header beat is taken, or in the
  // cycle before, lands first, so the header is checked against the new set.
  // The cases flip the set between accepted and rejected both ways.
  task automatic commit_by_header(input int set, input set_model_t first, input set_model_t second,
                                  input int lead);
    bit want_take;

    commit_set(set, first);
    drain();
    for (int w = 0; w < 8; w++) apb_write(12'(12'h020 + 4 * w), set_word(second, w));
    shadow[set] = second;
    want_take   = second.enable && shape_ok(second);
    source_on   = 1'b0;
    send_job(good_job(set, 1));

    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegCommit;
    pwdata = 32'(set);
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    if (lead == 0) begin
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = beats[0].data;
      s_axis_tlast  = beats[0].last;
    end
    @(negedge clk);
    check(pready && !pslverr, "commit next to a header completes");
    if (lead == 0) check(s_axis_tready, "header beat taken with the commit");
    tick();
    psel = 1'b0;
    penable = 1'b0;
    if (lead == 1) begin
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = beats[0].data;
      s_axis_tlast  = beats[0].last;
      @(negedge clk);
      check(s_axis_tready, "header beat taken after the commit");
      tick();
    end
    void'(beats.pop_front());
    beats_sent++;
    s_axis_tvalid = 1'b0;
    @(negedge clk);
    check(hdr_evt, "header accepted in the cycle after its beat");
    check(take_valid == want_take && take_set == hx_set_t'(set), $sformatf(
          "take %0b on set %0d after a commit %0d cycles ahead of the header, want %0b",
          take_valid,
          take_set,
          lead,
          want_take
          ));
    tick();
    source_on = 1'b1;
    drain();
    read_expect(RegSetLock, 32'h0);
  endtask

  task automatic test_commit_by_header();
    set_model_t good;
    set_model_t other;
    set_model_t disabled;
    set_model_t bad_shape;

    good = shadow[2];
    other = good;
    other.clip = 'h23;
    other.antennas = 3;
    disabled = good;
    disabled.enable = 0;
    bad_shape = good;
    bad_shape.streams = 3;
    for (int lead = 0; lead < 2; lead++) begin
      commit_by_header(2, good, other, lead);
      commit_by_header(2, disabled, good, lead);
      commit_by_header(2, good, disabled, lead);
      commit_by_header(2, good, bad_shape, lead);
      commit_by_header(2, bad_shape, good, lead);
    end
    commit_set(2, good);
    drain();
    $display("commits in and before the header cycle checked");
  endtask

  // ERROR LOG
  // Status beats are played back from end-of-job records of real jobs, so
  // the in-flight count stays consistent.
  task automatic hold_jobs(input job_spec_t specs[$]);
    auto_done = 1'b0;
    foreach (specs[i]) send_job(specs[i]);
    drain();
  endtask

  task automatic play_done();
    test_done.valid = 1'b1;
    test_done.eoj   = held_eoj.pop_front();
    tick();
    test_done = '0;
  endtask

  function automatic logic [31:0] log_word(input hx_eoj_t e);
    return {e.group, e.set, e.tag, 4'(e.status), 1'b1};
  endfunction

  task automatic test_error_log();
    logic [31:0] data;
    logic [31:0] jobs_before;
    logic [31:0] errors_before;
    job_spec_t specs[$];
    job_spec_t spec;
    hx_eoj_t logged[$];

    // ten rejected or shortened jobs and one good one
    specs.push_back(good_job(3, 1));
    specs.push_back(good_job(2, 1));
    for (int t = 0; t < 9; t++) begin
      spec = good_job((t % 2 != 0) ? 4 : 0, (t % 3 != 0) ? 0 : 2);
      if (t % 3 == 0) spec.beats = 1;
      specs.push_back(spec);
    end
    hold_jobs(specs);
    check(held_eoj.size() == 11, "eleven jobs held");
    do apb_read(RegLogPop, data); while (data[0]);
    read_expect(RegLogStatus, 0);
    apb_write(RegIrqStatus, 32'hF);
    apb_read(RegJobs, jobs_before);
    apb_read(RegErrors, errors_before);

    // read of an empty log meeting a push: returns empty, keeps the entry
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = RegLogPop;
    tick();
    penable = 1'b1;
    logged.push_back(held_eoj[0]);
    test_done.valid = 1'b1;
    test_done.eoj   = held_eoj.pop_front();
    @(negedge clk);
    check(pready && !pslverr && prdata == 0, "empty log read returns nothing");
    tick();
    psel = 1'b0;
    penable = 1'b0;
    test_done = '0;
    tick();
    read_expect(RegLogStatus, 1);

    // an OK status beat is not logged
    check(held_eoj[0].status == StOk, "second job is good");
    play_done();
    read_expect(RegLogStatus, 1);

    // fill to eight, then one dropped
    for (int t = 0; t < 8; t++) begin
      if (t < 7) logged.push_back(held_eoj[0]);
      play_done();
    end
    read_expect(RegLogStatus, 8);
    apb_read(RegIrqStatus, data);
    check(data == 32'hD, $sformatf("ERR, LOG_OVF and DONE raised, IRQ_STATUS 0x%0h", data));
    apb_write(RegIrqStatus, 32'hF);

    // read of a full log meeting a push: returns the head, keeps the push
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = RegLogPop;
    tick();
    penable = 1'b1;
    logged.push_back(held_eoj[0]);
    test_done.valid = 1'b1;
    test_done.eoj   = held_eoj.pop_front();
    @(negedge clk);
    check(pready && !pslverr, "log read completed");
    check_eq(64'(prdata), 64'(log_word(logged[0])), "head returned before the push");
    tick();
    void'(logged.pop_front());
    psel = 1'b0;
    penable = 1'b0;
    test_done = '0;
    tick();
    read_expect(RegLogStatus, 8);
    apb_read(RegIrqStatus, data);
    check(data == 32'h9, $sformatf("no overflow when the pop makes room, IRQ_STATUS 0x%0h", data));
    while (logged.size() != 0) read_expect(RegLogPop, log_word(logged.pop_front()));
    read_expect(RegLogStatus, 0);
    read_expect(RegLogPop, 0);

    apb_read(RegJobs, data);
    check_eq(64'(data - jobs_before), 11, "status beats counted");
    apb_read(RegErrors, data);
    check_eq(64'(data - errors_before), 10, "error status beats counted");
    apb_write(RegIrqStatus, 32'hF);
    auto_done = 1'b1;
    $display("error log checked");
  endtask

  // COUNTERS AND INTERRUPT MEETINGS
  task automatic read_meeting(input logic [11:0] addr, output logic [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    tick();
    penable = 1'b1;
    vec_evt = 1'b1;
    stat.valid = 1'b1;
    stat.nodes = 10'd3;
    stat.decisions = 5'd1;
    stat.k_sum = 9'd7;
    @(negedge clk);
    data = prdata;
    tick();
    psel = 1'b0;
    penable = 1'b0;
    vec_evt = 1'b0;
    stat = '0;
  endtask

  task automatic test_counters();
    logic [31:0] data;

    apb_write(RegCtrl, 32'h3);
    read_expect(RegCtrl, 32'h1);
    for (int a = 32'(RegJobs); a <= 32'(RegKdec); a += 4) read_expect(12'(a), 0);

    // vectors and tree statistics
    repeat (5) begin
      vec_evt = 1'b1;
      tick();
    end
    vec_evt = 1'b0;
    read_expect(RegVectors, 5);
    read_meeting(RegVectors, data);
    check_eq(64'(data), 5, "counter read meeting its increment returns the old value");
    read_expect(RegVectors, 6);
    read_meeting(RegNodesLo, data);
    check_eq(64'(data), 3, "node counter before its increment");
    read_expect(RegNodesLo, 6);
    read_expect(RegKsumLo, 14);
    read_expect(RegKdec, 2);
    read_expect(RegVectors, 7);

    // clear meeting an increment
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegCtrl;
    pwdata = 32'h3;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    vec_evt = 1'b1;
    stat.valid = 1'b1;
    stat.nodes = 10'd5;
    tick();
    psel = 1'b0;
    penable = 1'b0;
    vec_evt = 1'b0;
    stat = '0;
    tick();
    read_expect(RegVectors, 0);
    read_expect(RegNodesLo, 0);

    // the low half of a wide counter latches its high half
    stat.valid = 1'b1;
    stat.nodes = 10'd1023;
    stat.k_sum = 9'd511;
    stat.decisions = 5'd16;
    repeat (4_198_404) tick();
    stat = '0;
    tick();
    read_expect(RegNodesHi, 0);
    read_expect(RegNodesLo, 32'((64'd4_198_404 * 1023) & 64'hFFFF_FFFF));
    read_expect(RegNodesHi, 32'((64'd4_198_404 * 1023) >> 32));
    read_expect(RegKsumLo, 32'(64'd4_198_404 * 511));
    read_expect(RegKsumHi, 0);
    read_expect(RegKdec, 32'(64'd4_198_404 * 16));
    apb_write(RegCtrl, 32'h3);
    read_expect(RegNodesHi, 0);
    read_expect(RegNodesLo, 0);

    // W1C meeting a new event on the same bit keeps it set
    hold_jobs('{good_job(2, 1)});
    apb_write(RegIrqStatus, 32'hF);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = RegIrqStatus;
    pwdata = 32'hF;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    test_done.valid = 1'b1;
    test_done.eoj = held_eoj.pop_front();
    tick();
    psel = 1'b0;
    penable = 1'b0;
    test_done = '0;
    tick();
    read_expect(RegIrqStatus, 32'h8);
    apb_write(RegIrqEnable, 32'h8);
    tick();
    check(irq, "DONE interrupt asserted");
    apb_write(RegIrqEnable, 32'h0);
    tick();
    check(!irq, "interrupt follows its enable");
    apb_write(RegIrqStatus, 32'hF);
    auto_done = 1'b1;
    $display("counters and interrupt meetings checked");
  endtask

  // INPUT ENABLE
  task automatic test_input_enable();
    longint unsigned start = headers_seen;
    source_rate = 100;
    send_job(good_job(0, 8));
    send_job(good_job(1, 2));
    wait_cycles(3);
    apb_write(RegCtrl, 32'h0);
    wait_cycles(100);
    check(headers_seen - start == 1, $sformatf(
          "one header before IN_EN took effect, saw %0d", headers_seen - start));
    check(beats.size() == 1 + 4 + 1 + 2, "started packet completed, next one held");
    check(!s_axis_tready, "s_axis_tready low at the packet boundary");
    apb_write(RegCtrl, 32'h1);
    drain();
    $display("input enable checked");
  endtask

  // REPORT JOBS IN STATUS
  // Set 0 takes reports from here on. A report job stays in flight from its status beat until
  // its report beat, while its set reference is released at the status beat.
  task automatic report_beat();
    test_report = 1'b1;
    tick();
    test_report = 1'b0;
  endtask

  task automatic test_report_status();
    set_model_t m;
    job_spec_t spec;

    m = shadow[0];
    m.report = 1;
    commit_set(0, m);
    read_expect(12'h100, set_word(m, 0));

    // OK, OVERLONG and TRUNCATED report jobs, a SHORT one, and a rejected one asking for a report
    spec = good_job(0, 1);
    spec.extra = 2;
    hold_jobs('{good_job(0, 2), spec});
    spec = good_job(0, 5);
    spec.beats = 8 + 1 + 2;
    hold_jobs('{spec});
    spec = good_job(0, 3);
    spec.beats = 4;
    hold_jobs('{spec, good_job(6, 1)});
    check(held_eoj.size() == 5, "five jobs held");
    check(held_eoj[0].report && held_eoj[1].report && held_eoj[2].report,
          "accepted jobs of a report set take a report");
    check(held_eoj[1].status == StOverlong && held_eoj[2].status == StTruncated,
          "overlong and truncated jobs held");
    check(!held_eoj[3].report && held_eoj[3].status == StShort, "a short job takes no report");
    check(!held_eoj[4].report && held_eoj[4].status == StShape,
          "a rejected job takes no report");
    read_expect(RegStatus, 32'h0000_0501);
    read_expect(RegSetLock, 32'h01);

    // the first report job stays in flight after its status beat until its report beat
    play_done();
    read_expect(RegStatus, 32'h0000_0501);
    report_beat();
    read_expect(RegStatus, 32'h0000_0401);

    // two report beats held back while the last jobs finish; the set is released regardless
    play_done();
    play_done();
    read_expect(RegStatus, 32'h0000_0401);
    play_done();
    play_done();
    read_expect(RegSetLock, 32'h00);
    read_expect(RegStatus, 32'h0000_0201);
    report_beat();
    read_expect(RegStatus, 32'h0000_0101);
    wait_cycles(5);
    read_expect(RegStatus, 32'h0000_0101);
    report_beat();
    read_expect(RegStatus, 32'h0);
    auto_done = 1'b1;
    $display("report jobs in STATUS checked");
  endtask

  // A PRIORI LLRS
  function automatic set_model_t shape_set(input int streams, input int antennas, input int mod,
                                           input bit prior);
    set_model_t m = set_reset();
    m.enable = 1;
    m.streams = streams;
    m.antennas = antennas;
    foreach (m.mod[i]) m.mod[i] = (mod < 0) ? $urandom_range(4) : mod;
    m.prior = prior;
    m.extrinsic = 1'($urandom_range(1));
    return m;
  endfunction

  // sets 0 to 7: priors at 8x8 1024-QAM, 4x4 1024-QAM, 1x2 QPSK and 8x8 16-QAM, then
  // four sets without priors, mixed with 2x3 64-QAM and 3x5 mixed modulations with priors
  task automatic configure_prior_sets();
    commit_set(0, shape_set(8, 8, 4, 1));
    commit_set(1, shape_set(4, 4, 4, 1));
    commit_set(2, shape_set(1, 2, 0, 1));
    commit_set(3, shape_set(8, 8, 1, 1));
    commit_set(4, shape_set(8, 8, 4, 0));
    commit_set(5, shape_set(2, 3, 2, 1));
    commit_set(6, shape_set(3, 5, -1, 1));
    commit_set(7, shape_set(1, 2, 0, 0));
  endtask

  // every stream count at every modulation, and mixed modulations, with priors
  task automatic test_prior_shapes();
    set_model_t shapes[$];
    job_spec_t spec;
    int set;
    for (int n = 1; n <= 8; n++) begin
      for (int mod = 0; mod <= 4; mod++) shapes.push_back(shape_set(n, $urandom_range(8, n), mod, 1));
      shapes.push_back(shape_set(n, $urandom_range(8, n), -1, 1));
    end
    vec_rate = 70;
    set = 0;
    while (shapes.size() != 0) begin
      set_model_t m = shapes.pop_front();
      commit_set(set, m);
      spec = good_job(set, $urandom_range(6, 1));
      spec.low_codes = 25;
      send_job(spec);
      check(llr_count(m) >= 2 * m.streams && llr_count(m) <= 10 * m.streams, "LLR count in range");
      set++;
      if (set == NumSets || shapes.size() == 0) begin
        drain();
        set = 0;
      end
    end
    vec_rate = 100;
    $display("prior jobs at every shape and modulation: %0d jobs in all", jobs_sent);
  endtask

  // TLAST on the vector beat and on every prior beat of the first, a middle and the last
  // vector, and beats after the last prior beat
  task automatic test_prior_tlast();
    job_spec_t spec;
    int sets[4] = '{0, 1, 2, 3};
    int cut_jobs = 0;
    configure_prior_sets();
    vec_rate = 80;
    foreach (sets[i]) begin
      set_model_t m = shadow[sets[i]];
      int per_vector = 1 + prior_beats(m);
      int vectors[3] = '{0, 2, 4};
      foreach (vectors[v]) begin
        for (int j = 0; j < per_vector; j++) begin
          spec = good_job(sets[i], 5);
          spec.beats = m.streams + 1 + vectors[v] * per_vector + j + 1;
          send_job(spec);
          if (j < per_vector - 1) cut_jobs++;
          check(want_eoj[$].status == ((vectors[v] == 4 && j == per_vector - 1) ? StOk : StTruncated),
                "status of a job cut at a vector or prior beat");
          check(want_eoj[$].prior_cut == (j < per_vector - 1), "prior cut flag");
          check(want_eoj[$].delivered == 7'(vectors[v] + 1), "vectors delivered");
        end
      end
      for (int extra = 1; extra <= 3; extra += 2) begin
        spec = good_job(sets[i], 3);
        spec.extra = extra;
        send_job(spec);
        check(want_eoj[$].status == StOverlong && !want_eoj[$].prior_cut, "overlong after priors");
      end
      send_job(good_job(sets[i], 5));
    end
    // TLAST on a channel beat and on the noise beat of a prior job
    spec = good_job(1, 3);
    spec.beats = 2;
    send_job(spec);
    spec = good_job(1, 3);
    spec.beats = 5;
    send_job(spec);
    drain();
    vec_rate = 100;
    $display("prior TLAST positions: %0d jobs cut inside their priors", cut_jobs);
  endtask

  // a full raw vector buffer of prior jobs under a stalled consumer, then its drain
  task automatic fill_with_priors(input int set, input int jobs);
    longint unsigned start;
    longint unsigned first;
    longint unsigned taken;
    int per_vector = 1 + prior_beats(shadow[set]);
    vec_rate = 0;
    start = entries_sent;
    for (int j = 0; j < jobs; j++) send_job(good_job(set, 64));
    wait_cycles(1500);
    check(beats.size() != 0 && !s_axis_tready, "input stalled on a full buffer");
    first = beats_sent;
    wait_cycles(100);
    check(beats_sent == first, "no beat accepted while the buffer is full");
    check(entries_sent - start == 64'(RawDepth + 4 * per_vector), $sformatf(
          "entries held %0d, want %0d in the buffer and four vectors read out",
          entries_sent - start, RawDepth + 4 * per_vector));

    // one entry read a cycle, so a vector every 1 + P cycles
    vec_rate = 100;
    tick();
    taken = vecs_seen;
    wait_cycles(400);
    taken = vecs_seen - taken;
    check(taken >= 64'(400 / per_vector), $sformatf(
          "drained %0d vectors in 400 cycles at %0d entries each", taken, per_vector));
    drain();
    $display("raw buffer of prior jobs: %0d entries held, %0d vectors drained in 400 cycles",
             RawDepth + 4 * per_vector, taken);
  endtask

  task automatic test_prior_buffer();
    configure_prior_sets();
    fill_with_priors(0, 3);
    fill_with_priors(2, 5);
  endtask

  // full input rate through bank conflicts, with and without priors in turn
  task automatic test_prior_streaming();
    longint unsigned start;
    longint unsigned taken;
    int sets[3] = '{0, 2, 4};
    configure_prior_sets();
    source_rate = 100;
    vec_rate = 100;
    foreach (sets[i]) begin
      start = cycle;
      taken = beats_sent;
      for (int j = 0; j < 6; j++) send_job(good_job(sets[i], 64));
      drain();
      $display("streaming set %0d: %0d beats in %0d cycles", sets[i], beats_sent - taken,
               cycle - start);
      check((beats_sent - taken) * 100 >= (cycle - start - 40) * 90,
            "streaming input at 90% of a beat a cycle or better");
    end
  endtask

  // latency from the beat that completes a vector to vec_valid_o, in a quiet system
  task automatic measure_latency(input int set, output int latency);
    longint unsigned end_cycle;
    drain();
    send_job(good_job(set, 1));
    while (!(vec_valid && want_vec.size() != 0)) @(negedge clk);
    end_cycle = item_end_cycle;
    latency = int'(cycle - end_cycle);
    drain();
  endtask

  task automatic test_prior_latency();
    int latency;
    int sets[4] = '{0, 1, 2, 4};
    configure_prior_sets();
    foreach (sets[i]) begin
      measure_latency(sets[i], latency);
      $display("latency set %0d (%0d prior beats): vec_valid %0d cycles after the last beat",
               sets[i], prior_beats(shadow[sets[i]]), latency);
      check(latency <= 4, "front end and raw buffer within their 4 cycles");
    end
  endtask

  // prior and plain jobs in turn with random cuts, overlong jobs and backpressure
  task automatic test_prior_mixed();
    job_spec_t spec;
    int kind;
    int set;
    int prior_sets[6] = '{0, 1, 2, 3, 5, 6};
    int plain_sets[2] = '{4, 7};
    configure_prior_sets();
    source_rate = 80;
    for (int j = 0; j < 300; j++) begin
      set = (j % 2 == 0) ? prior_sets[$urandom_range(5)] : plain_sets[$urandom_range(1)];
      spec = good_job(set, $urandom_range(64, 1));
      kind = $urandom_range(99);
      if (kind < 15) begin
        spec.beats = $urandom_range(shadow[set].streams + 1 + spec.count
                                    * (1 + prior_beats(shadow[set])), 1);
      end else if (kind < 25) begin
        spec.extra = $urandom_range(6, 1);
      end
      spec.low_codes = $urandom_range(30);
      send_job(spec);
      while (beats.size() > 300) tick();
      if (j % 40 == 20) begin
        chan_rate = $urandom_range(100, 5);
        vec_rate  = $urandom_range(100, 5);
        eoj_rate  = $urandom_range(100, 5);
      end
    end
    drain();
    read_expect(RegStatus, 32'h0);
    source_rate = 100;
    chan_rate = 100;
    vec_rate = 100;
    eoj_rate = 100;
    $display("prior and plain jobs in turn: %0d jobs in all, %0d vectors", jobs_sent, vecs_seen);
  endtask

  // reset while a prior beat is being taken
  task automatic test_prior_reset();
    logic [31:0] data;
    int waits;
    int guard = 0;
    configure_prior_sets();
    source_rate = 100;
    vec_rate = 30;
    send_job(good_job(0, 64));
    send_job(good_job(2, 64));
    do begin
      @(negedge clk);
      guard++;
    end while (!(fired_kind == BeatPrior && vecs_seen > 2) && guard < 2000);
    check(guard < 2000, "prior beat reached before the reset");
    reset_with_access(12'h100, data, waits);
    check_eq(64'(data), 64'h880, "set 0 back to its reset value");
    read_expect(RegStatus, 0);
    vec_rate = 100;
    configure_prior_sets();
    send_job(good_job(0, 3));
    send_job(good_job(2, 5));
    send_job(good_job(4, 2));
    drain();
    $display("reset in mid-packet of a prior job checked");
  endtask

  // RESET IN MID-PACKET
  task automatic test_reset_mid_packet();
    logic [31:0] data;
    bit err;
    int waits;
    source_rate = 100;
    vec_rate = 30;
    send_job(good_job(0, 64));
    send_job(good_job(2, 64));
    wait_cycles(40);
    reset_with_access(12'h104, data, waits);
    check_eq(64'(data), 64'h249249, "set 0 back to its reset value");
    read_expect(RegStatus, 0);
    read_expect(RegLogStatus, 0);
    read_expect(12'h100, 32'h880);
    vec_rate = 100;
    configure_sets();
    send_job(good_job(0, 3));
    send_job(good_job(2, 5));
    drain();
    check(chans_seen > 0 && vecs_seen > 0, "traffic after reset");
    $display("reset in mid-packet checked");
  endtask

  // RUN
  initial begin
    // a falling edge at the start resets every flop before the first clock
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    seed   = Seed;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("seed %0d", seed);
    foreach (shadow[s]) shadow[s] = set_reset();
    test_first_access();
    test_register_map();
    configure_sets();
    test_header_codes();
    test_channel_banks();
    test_raw_buffer();
    test_commit();
    test_commit_by_header();
    test_error_log();
    test_input_enable();
    test_report_status();
    test_random_traffic();
    test_prior_shapes();
    test_prior_tlast();
    test_prior_buffer();
    test_prior_streaming();
    test_prior_latency();
    test_prior_mixed();
    test_prior_reset();
    configure_sets();
    test_counters();
    test_reset_mid_packet();
    $display("PASS: %0d checks, %0d jobs, %0d vectors, %0d cycles", checks, jobs_sent, vecs_seen,
             cycle);
    $finish;
  end

endmodule

// Testbench for the front end, configuration sets and register block together.
module tb_front;
  import hx_pkg::*;

  localparam int unsigned Seed = 32'd20261220;
  localparam int unsigned RandomJobs = 400;
  localparam longint unsigned TimeoutCycles = 8_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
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
  hx_done_t gen_done = '0;
  hx_done_t test_done = '0;
  logic vec_evt = 1'b0;
  hx_stat_t stat = '0;
  hx_cfg_req_t cfg_req;
  hx_cfg_rsp_t cfg_rsp;

  assign done = test_done.valid ? test_done : gen_done;

  hx_front u_front (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .in_en_i      (in_en),
      .sets_i       (sets),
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
      .sets_o      (sets)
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
      0: w = 32'(m.enable) | 32'(m.streams) << 4 | 32'(m.antennas) << 8 | 32'(m.k_policy) << 12
          | 32'(m.sic) << 16;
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
    c.enable = m.enable;
    c.streams = 4'(m.streams);
    c.antennas = 4'(m.antennas);
    c.k_policy = hx_kpol_e'(m.k_policy);
    c.sic_en = m.sic;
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
    waits = 0;
    @(negedge clk);
    while (!pready) begin
      waits++;
      @(negedge clk);
    end
    rdata = prdata;
    err = pslverr;
    tick();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input bit want_err = 0);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, 4'hF, rdata, err, waits);
    check(err == want_err, $sformatf("write 0x%03h pslverr %0d, want %0d", addr, err, want_err));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, input bit want_err = 0);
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
  typedef struct {
    logic [InWidth-1:0] data;
    bit last;
  } beat_t;

  beat_t beats[$];
  bit source_on = 1'b1;
  int source_rate = 100;
  longint unsigned beats_sent = 0;

  bit source_fire;
  bit in_reset;

  always @(negedge clk) begin
    source_fire = s_axis_tvalid && s_axis_tready && rst_ni;
    in_reset = !rst_ni;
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
  } job_spec_t;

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
    int vectors;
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
    if (spec.beats >= 0) begin
      total = spec.beats;
    end else begin
      total = n + 1 + spec.count + spec.extra;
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
    if (!rejected) c.job.cfg = set_struct(m);

    e = '0;
    e.tag = 8'(next_tag);
    e.set = 3'(spec.set);
    e.group = 16'(spec.group);
    e.declared = 7'(spec.count);
    e.status = status;
    e.holds_ref = !rejected;

    b.data = header;
    b.last = (total == 0);
    beats.push_back(b);

    // channel and noise beats
    for (int i = 0; i < total && i < n + 1; i++) begin
      b.data = random_wide();
      b.last = (i == total - 1);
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
      if (noise[23:0] < 24'd16) begin
        c.job.sigma2 = 24'd16;
        c.job.sigma2_clamped = 1'b1;
      end else begin
        c.job.sigma2 = noise[23:0];
      end
      e.sigma2_clamped = c.job.sigma2_clamped;
    end

    // vector beats
    vectors = total - (n + 1);
    for (int v = 0; v < vectors; v++) begin
      hx_vec_t y;
      b.data = random_wide();
      b.last = (v == vectors - 1);
      beats.push_back(b);
      if (!rejected && v < spec.count) begin
        y = '0;
        for (int a = 0; a < m.antennas; a++) y.y[a] = b.data[32*a+:32];
        y.tag = 8'(next_tag);
        y.job_end = (v == vectors - 1) || (v == spec.count - 1);
        want_vec.push_back(y);
      end
    end
    if (!rejected && vectors > 0) begin
      if (vectors < spec.count) begin
        e.status = StTruncated;
        e.delivered = 7'(vectors);
      end else if (vectors > spec.count) begin
        e.status = StOverlong;
        e.delivered = 7'(spec.count);
      end else begin
        e.delivered = 7'(spec.count);
      end
    end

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
        check(vec == want_vec[0], $sformatf("vector %0d of tag %0d: got tag %0d end %0b", vecs_seen,
                                            want_vec[0].tag, vec.tag, vec.job_end));
        void'(want_vec.pop_front());
        vecs_seen++;
      end
      if (eoj_valid && eoj_ready) begin
        check(want_eoj.size() != 0, "end-of-job record with none expected");
        check(eoj == want_eoj[0], $sformatf("end-of-job record\n got  %p\n want %p", eoj,
                                            want_eoj[0]));
        void'(want_eoj.pop_front());
        held_eoj.push_back(eoj);
        eojs_seen++;
      end
    end
  end

  always @(posedge clk) begin
    #1;
    chan_ready = ($urandom_range(99) < chan_rate);
    vec_ready = ($urandom_range(99) < vec_rate);
    eoj_ready = ($urandom_range(99) < eoj_rate);
  end

  // Done pulses stand in for the output formatter's status beats. Tests that
  // place a done pulse themselves turn the generator off first.
  bit auto_done_seen = 1'b1;

  always @(negedge clk) auto_done_seen = auto_done && rst_ni;

  always @(posedge clk) begin
    #1;
    gen_done = '0;
    if (auto_done_seen && held_eoj.size() != 0 && $urandom_range(3) == 0) begin
      gen_done.valid = 1'b1;
      gen_done.eoj = held_eoj.pop_front();
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) tick();
  endtask

  task automatic drain();
    int guard = 0;
    while ((beats.size() != 0 || want_chan.size() != 0 || want_vec.size() != 0
            || want_eoj.size() != 0 || (auto_done && held_eoj.size() != 0)) && guard < 200000) begin
      tick();
      guard++;
    end
    check(guard < 200000, $sformatf(
          "drain: %0d beats, %0d channels, %0d vectors, %0d records left", beats.size(),
          want_chan.size(), want_vec.size(), want_eoj.size()));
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
    next_tag = 0;
    foreach (shadow[s]) shadow[s] = set_reset();
    repeat (cycles) begin
      @(negedge clk);
      check(!s_axis_tready && !pready && !irq, "outputs quiet in reset");
      tick();
    end
    if (release_at_end) rst_ni = 1'b1;
  endtask

`include "tb_front_tests.svh"

endmodule

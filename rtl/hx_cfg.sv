// Configuration sets with staging, commit and per-set reference counts.
module hx_cfg
  import hx_pkg::*;
#(
    parameter int unsigned RefWidth = 8
) (
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic                      take_valid_i,
    input  hx_set_t                   take_set_i,
    input  hx_done_t                  done_i,
    input  hx_cfg_req_t               cfg_req_i,
    output hx_cfg_rsp_t               cfg_rsp_o,
    output hx_cfg_t     [NumSets-1:0] sets_o,
    output logic        [NumSets-1:0] set_ok_o
);

  localparam int unsigned WordShape = 0;
  localparam int unsigned WordMod = 1;
  localparam int unsigned WordK = 2;
  localparam int unsigned WordKGamma = 3;
  localparam int unsigned WordKappa = 4;
  localparam int unsigned WordLtv = 5;
  localparam int unsigned WordHtv = 6;
  localparam int unsigned MaxField = 8;

  typedef logic [ApbDataWidth-1:0] word_t;
  typedef logic [RefWidth-1:0] ref_t;

  // REGISTER LAYOUT
  function automatic word_t cfg_word(input hx_cfg_t cfg, input logic [2:0] index);
    word_t word;
    word = '0;
    unique case (index)
      3'(WordShape): begin
        word[0] = cfg.enable;
        word[7:4] = cfg.streams;
        word[11:8] = cfg.antennas;
        word[13:12] = cfg.k_policy;
        word[16] = cfg.sic_en;
        word[17] = cfg.report;
        word[18] = cfg.prior;
        word[19] = cfg.extrinsic;
      end
      3'(WordMod): begin
        for (int s = 0; s < MaxStreams; s++) begin
          word[3*s+:3] = cfg.mod[s];
        end
      end
      3'(WordK): begin
        word[4:0]   = cfg.k_fixed;
        word[12:8]  = cfg.k_low;
        word[20:16] = cfg.k_high;
      end
      3'(WordKGamma): begin
        word[4:0]   = cfg.k_gamma_low;
        word[12:8]  = cfg.k_gamma_mid;
        word[20:16] = cfg.k_gamma_high;
      end
      3'(WordKappa): word[KappaWidth-1:0] = cfg.kappa_th;
      3'(WordLtv):   word[PedWidth-1:0] = cfg.ltv;
      3'(WordHtv):   word[PedWidth-1:0] = cfg.htv;
      default: begin
        word[7:0]  = cfg.llr_scale;
        word[14:8] = cfg.llr_clip;
      end
    endcase
    return word;
  endfunction

  function automatic hx_cfg_t cfg_write(input hx_cfg_t cfg, input logic [2:0] index,
                                        input word_t word);
    hx_cfg_t result;
    result = cfg;
    unique case (index)
      3'(WordShape): begin
        result.enable   = word[0];
        result.streams  = word[7:4];
        result.antennas = word[11:8];
        result.k_policy = hx_kpol_e'(word[13:12]);
        result.sic_en   = word[16];
        result.report   = word[17];
        result.prior    = word[18];
        result.extrinsic = word[19];
      end
      3'(WordMod): begin
        for (int s = 0; s < MaxStreams; s++) begin
          result.mod[s] = hx_mod_e'(word[3*s+:3]);
        end
      end
      3'(WordK): begin
        result.k_fixed = word[4:0];
        result.k_low   = word[12:8];
        result.k_high  = word[20:16];
      end
      3'(WordKGamma): begin
        result.k_gamma_low  = word[4:0];
        result.k_gamma_mid  = word[12:8];
        result.k_gamma_high = word[20:16];
      end
      3'(WordKappa): result.kappa_th = word[KappaWidth-1:0];
      3'(WordLtv):   result.ltv = word[PedWidth-1:0];
      3'(WordHtv):   result.htv = word[PedWidth-1:0];
      default: begin  // LLR word
        result.llr_scale = word[7:0];
        result.llr_clip  = word[14:8];
      end
    endcase
    return result;
  endfunction

  // SET CHECKS
  // These are the header rules of the front end that read the named set alone
  // (DISABLED and SHAPE).
  function automatic logic k_bad(input hx_k_t k);
    return (k == '0) || (k > hx_k_t'(MaxK));
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the check reads only the enable, stream, antenna, modulation and K fields
  function automatic logic cfg_ok(input hx_cfg_t cfg);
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
    return cfg.enable && !bad;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  localparam logic SetOkReset = cfg_ok(CfgReset);

  // REFERENCE COUNTS
  ref_t [NumSets-1:0] refs_q;
  logic [NumSets-1:0] take_hit;
  logic [NumSets-1:0] release_hit;
  logic [NumSets-1:0] locked;

  always_comb begin
    for (int s = 0; s < NumSets; s++) begin
      take_hit[s] = take_valid_i && (take_set_i == hx_set_t'(s));
      release_hit[s] = done_i.valid && done_i.eoj.holds_ref && (done_i.eoj.set == hx_set_t'(s));
      locked[s] = (refs_q[s] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_q <= '0;
    end else begin
      for (int s = 0; s < NumSets; s++) begin
        refs_q[s] <= refs_q[s] + ref_t'(take_hit[s]) - ref_t'(release_hit[s]);
      end
    end
  end

  // STAGING AND COMMIT
  // A commit is judged on the count before this cycle's release and against
  // this cycle's take, so the header wins a same-cycle meeting. The set check
  // is written by the same commit as the set, so that the front end can take
  // it from a register and still see a commit of the header beat's cycle.
  hx_cfg_t staging_q;
  hx_cfg_t [NumSets-1:0] sets_q;
  logic [NumSets-1:0] set_ok_q;  // set check of the committed set
  logic staging_ok;
  hx_set_t commit_set;
  logic commit_ok;

  assign commit_set = cfg_req_i.wdata[2:0];
  assign cfg_rsp_o.refused = cfg_req_i.commit && (locked[commit_set] || take_hit[commit_set]);
  assign commit_ok = cfg_req_i.commit && !cfg_rsp_o.refused;
  assign staging_ok = cfg_ok(staging_q);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= CfgReset;
      sets_q <= {NumSets{CfgReset}};
      set_ok_q <= {NumSets{SetOkReset}};
    end else begin
      if (cfg_req_i.stg_write) begin
        staging_q <= cfg_write(staging_q, cfg_req_i.word, cfg_req_i.wdata);
      end
      if (commit_ok) begin
        sets_q[commit_set]   <= staging_q;
        set_ok_q[commit_set] <= staging_ok;
      end
    end
  end

  assign sets_o = sets_q;
  assign set_ok_o = set_ok_q;
  assign cfg_rsp_o.locked = locked;

  // READ BACK
  assign cfg_rsp_o.rdata = cfg_word(
      cfg_req_i.rd_set ? sets_q[cfg_req_i.rd_index] : staging_q, cfg_req_i.rd_word
  );

  // ASSERTIONS
  a_no_commit_and_stage :
  assert property (@(posedge clk) disable iff (!rst_ni) !(cfg_req_i.commit && cfg_req_i.stg_write))
  else $error("hx_cfg: commit and staging write in one cycle");

  for (genvar s = 0; s < NumSets; s++) begin : g_ref_checks
    a_ref_overflow :
    assert property (@(posedge clk) disable iff (!rst_ni) take_hit[s] && !release_hit[s] |-> refs_q[s] != '1)
    else $error("hx_cfg: reference count overflow on set %0d", s);

    a_ref_underflow :
    assert property (@(posedge clk) disable iff (!rst_ni) release_hit[s] && !take_hit[s] |-> refs_q[s] != '0)
    else $error("hx_cfg: release of an unreferenced set %0d", s);

    a_locked_unchanged :
    assert property (@(posedge clk) disable iff (!rst_ni) (refs_q[s] != '0) || take_hit[s] |=> $stable(
        sets_q[s]
    ))
    else $error("hx_cfg: set %0d changed while referenced", s);

    a_set_ok :
    assert property (@(posedge clk) disable iff (!rst_ni) set_ok_q[s] == cfg_ok(sets_q[s]))
    else $error("hx_cfg: check bit of set %0d differs from the committed set", s);

    a_set_ok_stable :
    assert property (@(posedge clk) disable iff (!rst_ni) !(commit_ok && (commit_set == hx_set_t'(s))) |=> $stable(
        set_ok_q[s]
    ))
    else $error("hx_cfg: check bit of set %0d changed without a commit", s);
  end

endmodule

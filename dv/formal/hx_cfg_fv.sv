// Formal harness: referenced configuration sets refuse commits and keep their fields.
module hx_cfg_fv
  import hx_pkg::*;
#(
    localparam int unsigned StimWidth = 62
) (
    input logic                 clk,
    input logic                 rst_ni,
    input logic [StimWidth-1:0] stim
);

  localparam int unsigned RefWidth = 8;  // the unit's default
  localparam int unsigned ModelWidth = RefWidth + 1;
  localparam int unsigned MaxRefs = (1 << RefWidth) - 1;

  typedef logic [ModelWidth-1:0] model_t;

  // STIMULUS
  logic take_raw;
  hx_set_t take_set;
  logic done_raw;
  logic done_holds_ref;
  hx_set_t done_set;
  logic commit_raw;
  logic stage_raw;
  logic [2:0] stage_word;
  logic [ApbDataWidth-1:0] wdata;
  logic read_set;
  hx_set_t read_index;
  logic [2:0] read_word;

  assign take_raw       = stim[0];
  assign take_set       = stim[3:1];
  assign done_raw       = stim[4];
  assign done_holds_ref = stim[5];
  assign done_set       = stim[8:6];
  assign commit_raw     = stim[9] && stim[10];
  assign stage_raw      = stim[11];
  assign stage_word     = stim[14:12];
  assign wdata          = stim[46:15];
  assign read_set       = stim[47];
  assign read_index     = stim[50:48];
  assign read_word      = stim[53:51];

  // REFERENCE MODEL
  // Jobs take a reference at their header and give it back with their done pulse. The
  // environment keeps at most MaxRefs jobs in flight per set and releases only held sets.
  model_t [NumSets-1:0] refs_model_q;
  logic take_valid;
  logic release_valid;
  hx_done_t done;
  hx_cfg_req_t request;
  // Read-back data and the set checks are not part of these properties.
  // verilator lint_off UNUSEDSIGNAL
  hx_cfg_rsp_t response;
  logic [NumSets-1:0] set_ok;
  // verilator lint_on UNUSEDSIGNAL
  hx_cfg_t [NumSets-1:0] sets;

  assign take_valid = take_raw && refs_model_q[take_set] != model_t'(MaxRefs);
  assign release_valid = done_raw && done_holds_ref && refs_model_q[done_set] != '0;

  always_comb begin
    done = '0;
    done.valid = done_raw && (!done_holds_ref || release_valid);
    done.eoj.holds_ref = done_holds_ref;
    done.eoj.set = done_set;
    done.eoj.tag = stim[61:54];

    request = '0;
    request.commit = commit_raw;
    request.stg_write = stage_raw && !commit_raw;
    request.word = stage_word;
    request.wdata = wdata;
    request.rd_set = read_set;
    request.rd_index = read_index;
    request.rd_word = read_word;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_model_q <= '0;
    end else begin
      for (int s = 0; s < NumSets; s++) begin
        refs_model_q[s] <= refs_model_q[s]
            + model_t'(take_valid && take_set == hx_set_t'(s))
            - model_t'(release_valid && done_set == hx_set_t'(s));
      end
    end
  end

  hx_cfg u_dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .take_valid_i(take_valid),
      .take_set_i  (take_set),
      .done_i      (done),
      .cfg_req_i   (request),
      .cfg_rsp_o   (response),
      .sets_o      (sets),
      .set_ok_o    (set_ok)
  );

  // COMMIT OUTCOME
  hx_set_t commit_set;
  logic [NumSets-1:0] protect;
  logic [NumSets-1:0] accept;

  assign commit_set = wdata[2:0];

  always_comb begin
    for (int s = 0; s < NumSets; s++) begin
      protect[s] = request.commit && commit_set == hx_set_t'(s)
          && (refs_model_q[s] != '0 || (take_valid && take_set == hx_set_t'(s)));
      accept[s] = request.commit && commit_set == hx_set_t'(s) && !protect[s];
    end
  end

`ifdef FORMAL
  // PAST VALUES
  logic [NumSets-1:0] protect_q;
  logic [NumSets-1:0] accept_q;
  hx_cfg_t [NumSets-1:0] sets_q;
  logic past_valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      protect_q <= '0;
      accept_q <= '0;
      past_valid_q <= 1'b0;
    end else begin
      protect_q <= protect;
      accept_q <= accept;
      past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    sets_q <= sets;
  end

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (!init_q || !rst_ni);
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      assert (response.refused == (request.commit && protect[commit_set]));
      for (int s = 0; s < NumSets; s++) begin
        assert (response.locked[s] == (refs_model_q[s] != '0));
        if (past_valid_q) begin
          assert (!protect_q[s] || sets[s] == sets_q[s]);
          assert (accept_q[s] || sets[s] == sets_q[s]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_ni && !init_q) begin
      cover (response.refused && take_valid && refs_model_q[commit_set] == '0);
      cover (past_valid_q && sets[3] != sets_q[3]);
    end
  end
`else
  // The assertions sample rst_ni to disable themselves, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  // PROPERTIES
  a_refused :
  assert property (@(posedge clk) disable iff (!rst_ni)
      response.refused == (request.commit && protect[commit_set]))
  else $error("hx_cfg_fv: commit refusal differs from the reference count");

  for (genvar s = 0; s < NumSets; s++) begin : g_set
    a_locked :
    assert property (@(posedge clk) disable iff (!rst_ni)
        response.locked[s] == (refs_model_q[s] != '0))
    else $error("hx_cfg_fv: set %0d reference count lost track", s);

    a_protected :
    assert property (@(posedge clk) disable iff (!rst_ni) protect[s] |=> $stable(sets[s]))
    else $error("hx_cfg_fv: referenced set %0d changed on a commit", s);

    a_commit_only :
    assert property (@(posedge clk) disable iff (!rst_ni) !accept[s] |=> $stable(sets[s]))
    else $error("hx_cfg_fv: set %0d changed without an accepted commit", s);

    c_refused_take :
    cover property (@(posedge clk) disable iff (!rst_ni) protect[s] && refs_model_q[s] == '0);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule

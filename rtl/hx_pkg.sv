// Shared sizes, field types and the structs passed between detector units.
package hx_pkg;

  // SIZES
  localparam int unsigned MaxStreams = 8;
  localparam int unsigned MaxAntennas = 8;
  localparam int unsigned MaxLevels = 2 * MaxStreams;
  localparam int unsigned MaxK = 16;
  localparam int unsigned NumSets = 8;
  localparam int unsigned NumSlots = 8;
  localparam int unsigned NumContexts = 64;
  localparam int unsigned MaxVectors = 64;
  localparam int unsigned RawDepth = 512;
  localparam int unsigned ErrLogDepth = 8;
  localparam int unsigned OffDiag = MaxStreams * (MaxStreams - 1) / 2;

  // PORT WIDTHS
  localparam int unsigned InWidth = 256;
  localparam int unsigned OutWidth = 128;
  localparam int unsigned OutUserWidth = 16;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // NUMBER FORMATS
  localparam int unsigned SampleWidth = 16;  // H and y, signed Q4.11
  localparam int unsigned SampleFrac = 11;
  localparam int unsigned Sigma2Width = 24;  // noise variance, unsigned U6.18
  localparam int unsigned Sigma2Frac = 18;
  localparam logic [23:0] Sigma2Min = 24'd16;
  localparam int unsigned SigmaWidth = 18;  // noise deviation, unsigned U3.15
  localparam int unsigned SigmaFrac = 15;
  localparam int unsigned InvSigma2Width = 24;  // 1/sigma2, unsigned U14.10
  localparam int unsigned InvSigma2Frac = 10;
  localparam int unsigned RWidth = 18;  // R entries, signed Q6.11
  localparam int unsigned RFrac = 11;
  localparam int unsigned QWidth = 16;  // Q1^H entries, signed Q1.14
  localparam int unsigned QFrac = 14;
  localparam int unsigned GramWidth = 32;  // Gram entries, signed Q15.16
  localparam int unsigned GramFrac = 16;
  localparam int unsigned ResWidth = 20;  // tree residuals, signed Q8.11
  localparam int unsigned ResFrac = 11;
  localparam int unsigned PedWidth = 24;  // partial distances, unsigned U10.14
  localparam int unsigned PedFrac = 14;
  localparam int unsigned KappaWidth = 16;  // condition number, unsigned U8.8
  localparam int unsigned KappaFrac = 8;
  localparam int unsigned SymWidth = 5;  // PAM index, symbol = 2*index - (P-1)
  localparam int unsigned KWidth = 5;  // K from 1 to 16
  localparam int unsigned LlrWidth = 8;
  localparam int unsigned MaxBits = 2 * 5 * MaxStreams;  // LLRs per vector
  localparam int unsigned MaxLevelBits = 5;  // label bits of one real level
  localparam int unsigned PriorBeatBytes = InWidth / 8;  // a priori LLRs per prior beat
  localparam int unsigned MaxPriorBeats = (MaxBits + PriorBeatBytes - 1) / PriorBeatBytes;

  // FIELD TYPES
  typedef logic [2:0] hx_set_t;
  typedef logic [2:0] hx_slot_t;
  typedef logic [7:0] hx_tag_t;
  typedef logic [5:0] hx_ctx_idx_t;
  typedef logic [5:0] hx_vidx_t;  // vector index inside a job
  typedef logic [6:0] hx_count_t;  // vector count, 0 to 64
  typedef logic [15:0] hx_group_t;  // tone group identifier
  typedef logic [KWidth-1:0] hx_k_t;
  typedef logic [SymWidth-1:0] hx_sym_t;
  typedef logic [PedWidth-1:0] hx_ped_t;
  typedef logic signed [ResWidth-1:0] hx_res_t;
  typedef logic signed [RWidth-1:0] hx_r_t;
  typedef logic [Sigma2Width-1:0] hx_sigma2_t;
  typedef logic [InvSigma2Width-1:0] hx_inv_sigma2_t;
  typedef logic [KappaWidth-1:0] hx_kappa_t;
  typedef logic signed [LlrWidth-1:0] hx_llr_t;

  // complex sample, {Q, I}
  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } hx_cplx16_t;

  // complex R entry, {Q, I}
  typedef struct packed {
    hx_r_t q;
    hx_r_t i;
  } hx_cplx_r_t;

  // complex Gram entry, {Q, I}
  typedef struct packed {
    logic signed [GramWidth-1:0] q;
    logic signed [GramWidth-1:0] i;
  } hx_cplx_gram_t;

  typedef enum logic [2:0] {
    ModQpsk = 3'd0,
    Mod16   = 3'd1,
    Mod64   = 3'd2,
    Mod256  = 3'd3,
    Mod1024 = 3'd4
  } hx_mod_e;

  typedef enum logic [1:0] {
    KpolFixed   = 2'd0,
    KpolChannel = 2'd1,
    KpolGamma   = 2'd2,
    KpolMin     = 2'd3
  } hx_kpol_e;

  // job status codes; codes from StShape upward reject the job
  typedef enum logic [3:0] {
    StOk        = 4'd0,
    StTruncated = 4'd1,
    StOverlong  = 4'd2,
    StDisabled  = 4'd3,
    StCount     = 4'd4,
    StReserved  = 4'd5,
    StShape     = 4'd6,
    StShort     = 4'd7
  } hx_status_e;

  // CONFIGURATION SET
  typedef struct packed {
    logic extrinsic;  // prior jobs return extrinsic LLRs
    logic prior;  // every vector beat is followed by its a priori LLRs
    logic report;  // per-stream SNR and EVM report after the status beat
    logic enable;
    logic [3:0] streams;  // 1 to 8
    logic [3:0] antennas;  // 1 to 8, at least streams
    hx_mod_e [MaxStreams-1:0] mod;  // per original stream
    hx_kpol_e k_policy;
    hx_k_t k_fixed;
    hx_k_t k_low;
    hx_k_t k_high;
    hx_k_t k_gamma_low;  // gamma <= LTV
    hx_k_t k_gamma_mid;  // LTV < gamma <= HTV
    hx_k_t k_gamma_high;  // gamma > HTV
    logic sic_en;
    hx_kappa_t kappa_th;
    hx_ped_t ltv;
    hx_ped_t htv;
    logic [7:0] llr_scale;  // U4.4
    logic [6:0] llr_clip;
  } hx_cfg_t;

  localparam hx_cfg_t CfgReset = '{
      extrinsic: 1'b0,
      prior: 1'b0,
      report: 1'b0,
      enable: 1'b0,
      streams: 4'd8,
      antennas: 4'd8,
      mod: {MaxStreams{Mod16}},
      k_policy: KpolFixed,
      k_fixed: 5'd10,
      k_low: 5'd2,
      k_high: 5'd12,
      k_gamma_low: 5'd10,
      k_gamma_mid: 5'd5,
      k_gamma_high: 5'd2,
      sic_en: 1'b0,
      kappa_th: 16'h0A00,
      ltv: 24'd12288,
      htv: 24'd49152,
      llr_scale: 8'h20,
      llr_clip: 7'd64
  };

  // JOB DESCRIPTOR
  typedef struct packed {
    hx_tag_t tag;
    hx_set_t set;
    hx_group_t group;
    hx_count_t declared;
    hx_status_e status;  // header and channel errors only
    logic holds_ref;  // job holds a reference on its set
    logic sigma2_clamped;
    hx_sigma2_t sigma2;  // after clamping
    hx_cfg_t cfg;  // snapshot taken at header acceptance
  } hx_job_t;

  // END-OF-JOB RECORD, front end to output formatter
  typedef struct packed {
    logic prior_cut;  // TLAST cut the a priori LLRs of the job's last vector
    logic report;  // accepted job whose set takes a report
    hx_tag_t tag;
    hx_set_t set;
    hx_group_t group;
    hx_status_e status;
    hx_count_t declared;
    hx_count_t delivered;
    logic holds_ref;
    logic sigma2_clamped;
  } hx_eoj_t;

  // CHANNEL, front end to QR
  typedef struct packed {
    hx_job_t job;
    hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] h;  // [column][antenna]
  } hx_chan_t;

  // upper triangle of a complex R: real diagonal and row-major off-diagonal
  typedef struct packed {
    hx_r_t [MaxStreams-1:0] diag;
    hx_cplx_r_t [OffDiag-1:0] off;  // index hx_off_index(row, column)
  } hx_rmat_t;

  // extra fraction bits of a scaled R entry, below the 11 of hx_r_t
  localparam int unsigned RFracExtra = 4;
  typedef logic [RFracExtra-1:0] hx_rfrac_t;

  typedef struct packed {
    hx_rfrac_t q;
    hx_rfrac_t i;
  } hx_cplx_rfrac_t;

  // extra fraction bits of every entry of a scaled R, laid out as hx_rmat_t
  typedef struct packed {
    hx_rfrac_t [MaxStreams-1:0] diag;
    hx_cplx_rfrac_t [OffDiag-1:0] off;
  } hx_rmat_frac_t;

  typedef logic signed [GramWidth-1:0] hx_gram_real_t;

  typedef struct packed {
    hx_gram_real_t [MaxStreams-1:0] diag;
    hx_cplx_gram_t [OffDiag-1:0] off;
  } hx_gram_t;

  // QR RESULT, QR to condition-number estimator
  typedef struct packed {
    hx_job_t job;
    logic [MaxStreams-1:0][2:0] perm;  // perm[i] = original stream of detection column i
    hx_rmat_t r;  // R of [H; sigma I] in detection order
    hx_gram_t gram;  // H^H H in detection order
    hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] qh;  // Q1^H, [row][antenna], Q1.14
    hx_inv_sigma2_t inv_sigma2;
  } hx_qr_res_t;

  // QR ORDER, QR to condition-number estimator as soon as the detection order is final
  typedef struct packed {
    hx_job_t job;
    logic [MaxStreams-1:0][2:0] perm;
    hx_gram_t gram;  // H^H H in detection order, as in hx_qr_res_t
  } hx_qr_order_t;

  // CONTEXT, condition-number estimator to context store
  typedef struct packed {
    hx_job_t job;
    logic [MaxStreams-1:0][2:0] perm;
    hx_rmat_t r;  // columns scaled to the integer constellation grid
    hx_rmat_frac_t r_frac;  // fraction bits of the scaled R below those of r
    hx_cplx16_t [MaxStreams-1:0][MaxAntennas-1:0] qh;
    hx_inv_sigma2_t inv_sigma2;
    hx_kappa_t kappa;
    hx_k_t chan_k;
    logic singular;
  } hx_ctx_t;

  // SLOT DESCRIPTOR, the fields every detection-slot consumer keeps
  typedef struct packed {
    logic extrinsic;  // prior job returning extrinsic LLRs
    logic prior;  // the job carries a priori LLRs
    logic report;  // the job takes a report
    hx_tag_t tag;
    hx_set_t set;
    logic [3:0] streams;
    logic [3:0] antennas;
    hx_mod_e [MaxStreams-1:0] mod_det;  // modulation per detection column
    logic [MaxStreams-1:0][2:0] perm;
    hx_kpol_e k_policy;
    hx_k_t k_fixed;
    hx_k_t chan_k;
    hx_k_t k_gamma_low;
    hx_k_t k_gamma_mid;
    hx_k_t k_gamma_high;
    logic sic_en;
    hx_ped_t ltv;
    hx_ped_t htv;
    hx_sigma2_t sigma2;
    hx_inv_sigma2_t inv_sigma2;
    logic [7:0] llr_scale;
    logic [6:0] llr_clip;
  } hx_slot_desc_t;

  // CONTEXT BROADCAST, context loader to rotation, engines and LLR generator
  localparam int unsigned BcastWidth = RWidth + (MaxStreams - 1) * 2 * RWidth;

  typedef enum logic [1:0] {
    BcDesc = 2'd0,  // payload holds hx_slot_desc_t in its low bits
    BcQh   = 2'd1,  // payload[255:0] holds Q1^H row index
    BcRcol = 2'd2,  // complex column index: {r(index-1,index) .. r(0,index), r(index,index)}
    BcRfrac = 2'd3  // payload[255:0] holds the extra fraction bits of every R entry
  } hx_bc_kind_e;

  typedef struct packed {
    logic valid;
    hx_slot_t slot;
    hx_bc_kind_e kind;
    logic [2:0] index;
    logic last;  // final beat of this slot's load
    logic [BcastWidth-1:0] payload;
  } hx_bcast_t;

  // JOB DONE, output formatter to sets, context store and registers
  typedef struct packed {
    logic valid;  // status beat accepted on m_axis this cycle
    hx_eoj_t eoj;
  } hx_done_t;

  // DISPATCH, context store to rotation, one per job that holds a context
  typedef struct packed {
    hx_slot_t slot;
    hx_tag_t tag;
    hx_ctx_idx_t ctx;
  } hx_dispatch_t;

  // A PRIORI LLRS of one vector or bundle, in output order
  typedef hx_llr_t [MaxBits-1:0] hx_la_t;

  // RAW VECTOR, front end to rotation
  typedef struct packed {
    hx_la_t la;  // a priori LLRs, zero at and beyond the LLR count and where cut
    logic prior;  // the job carries a priori LLRs
    hx_cplx16_t [MaxAntennas-1:0] y;
    hx_tag_t tag;
    logic job_end;
  } hx_vec_t;

  // TREE RECORD, one survivor or passenger between engines
  typedef struct packed {
    logic live;  // carries a candidate of the current member
    hx_sym_t [MaxLevels-1:0] path;  // symbol index per engine position
    hx_ped_t ped;  // current member's partial distance
    logic [MaxStreams-1:0] pass_live;  // finished member's candidate present
    hx_ped_t [MaxStreams-1:0] pass_ped;  // finished members' distances
    hx_res_t [MaxLevels-1:0] res;  // residuals per engine position
  } hx_rec_t;

  // BUNDLE SIDEBAND, constant across the records of one bundle
  typedef struct packed {
    logic prior;  // the job carries a priori LLRs
    hx_slot_t slot;
    hx_tag_t tag;
    hx_vidx_t first_index;  // vector index of member 0
    logic [3:0] members;  // 1 to 8
    logic [4:0] levels;  // real levels per member, 2 * streams
    logic job_end;  // bundle holds the job's last vector
  } hx_bnd_t;

  // CONVERTED PRIORS of one real level, rotation to the engines
  typedef struct packed {
    logic [MaxLevelBits-1:0] neg;  // bit t: the L_A of label bit t is negative
    hx_ped_t [MaxLevelBits-1:0] weight;  // |L_A| of label bit t in PED units
  } hx_prior_lvl_t;

  // converted priors of a bundle per engine position
  typedef hx_prior_lvl_t [MaxLevels-1:0] hx_prior_t;

  // LLR VECTOR, LLR generator to output formatter
  typedef struct packed {
    hx_tag_t tag;
    hx_vidx_t index;
    logic job_end;
    logic [6:0] bytes;  // LLR count, 2 to 80
    hx_llr_t [MaxBits-1:0] llr;  // llr[0] is stream 0, bit 0
  } hx_llr_vec_t;

  // HARD DECISIONS, LLR generator to quality unit, one per finished bundle
  typedef struct packed {
    hx_slot_t slot;
    hx_tag_t tag;
    hx_vidx_t first_index;
    logic [3:0] members;
    logic [4:0] levels;
    logic job_end;
    logic report;  // the slot's job takes a report
    hx_sym_t [MaxLevels-1:0] path;  // member m's decision at positions m*levels upward
  } hx_hard_t;

  // QUALITY REPORT, quality unit to output formatter, one per report job
  typedef logic [7:0] hx_qcode_t;

  typedef struct packed {
    hx_tag_t tag;
    hx_qcode_t [MaxStreams-1:0] evm;  // per original stream
    hx_qcode_t [MaxStreams-1:0] snr;  // per original stream
  } hx_report_t;

  // STATISTICS EVENTS, tree to registers
  typedef struct packed {
    logic valid;
    logic [9:0] nodes;  // child PEDs computed this cycle over all engines
    logic [4:0] decisions;  // K decisions made this cycle
    logic [8:0] k_sum;  // sum of those K values
  } hx_stat_t;

  // ERROR LOG ENTRY
  typedef struct packed {
    hx_status_e status;
    hx_tag_t tag;
    hx_set_t set;
    hx_group_t group;
  } hx_err_t;

  // REGISTER BLOCK TO CONFIGURATION SETS
  typedef struct packed {
    logic stg_write;  // staging word write
    logic commit;  // COMMIT write, set number in wdata[2:0]
    logic [2:0] word;  // staging word, 0 SHAPE to 7 LLR
    logic [ApbDataWidth-1:0] wdata;
    logic rd_set;  // read a committed set, else staging
    hx_set_t rd_index;  // committed set to read
    logic [2:0] rd_word;
  } hx_cfg_req_t;

  // CONFIGURATION SETS TO REGISTER BLOCK
  typedef struct packed {
    logic [ApbDataWidth-1:0] rdata;  // word chosen by rd_set, rd_index and rd_word
    logic refused;  // the commit of this cycle is refused
    logic [NumSets-1:0] locked;  // set holds at least one reference
  } hx_cfg_rsp_t;

  // HELPERS
  function automatic int unsigned hx_off_index(input int unsigned row, input int unsigned col);
    // row-major over row < col
    return row * (2 * MaxStreams - row - 1) / 2 + (col - row - 1);
  endfunction

  function automatic logic [2:0] hx_mod_bits(input hx_mod_e mod);
    return 3'(mod) + 3'd1;  // bits per real dimension
  endfunction

  function automatic logic [5:0] hx_pam_size(input hx_mod_e mod);
    return 6'd2 << mod;
  endfunction

  function automatic logic hx_rejected(input hx_status_e status);
    return status >= StDisabled;
  endfunction

endpackage

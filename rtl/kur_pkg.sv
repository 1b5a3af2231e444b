// kuressaare-mimo shared definitions

// Not every build reads every constant of the package
// verilator lint_off UNUSEDPARAM
package kur_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned num_engines;
    int unsigned num_paths;
    int unsigned max_layers;
    int unsigned max_antennas;
    int unsigned max_tuple;
    int unsigned rob_depth;
    int unsigned ingress_vectors;
    int unsigned num_contexts;
    int unsigned array_macs;
    int unsigned gram_macs;
    int unsigned max_reads;
    int unsigned result_fifo_depth;
    int unsigned queue_depth;
  } cfg_t;

  localparam cfg_t DefaultCfg = '{
      num_engines: 12,
      num_paths: 6,
      max_layers: 8,
      max_antennas: 32,
      max_tuple: 16,
      rob_depth: 128,
      ingress_vectors: 128,
      num_contexts: 4,
      array_macs: 64,
      gram_macs: 16,
      max_reads: 16,
      result_fifo_depth: 4,
      queue_depth: 16
  };

  // Struct widths follow the default configuration. A smaller configuration
  // (formal, unit benches) leaves the upper bits of indices unused.
  localparam int unsigned MaxLayers = DefaultCfg.max_layers;
  localparam int unsigned MaxAntennas = DefaultCfg.max_antennas;
  localparam int unsigned MaxTuple = DefaultCfg.max_tuple;
  localparam int unsigned MaxBitsPerSymbol = 8;
  localparam int unsigned MaxBits = MaxLayers * MaxBitsPerSymbol;
  localparam int unsigned NumContexts = DefaultCfg.num_contexts;

  localparam int unsigned LayerW = $clog2(MaxLayers);
  localparam int unsigned LayerCountW = $clog2(MaxLayers + 1);
  localparam int unsigned AntennaW = $clog2(MaxAntennas);
  localparam int unsigned AntennaCountW = $clog2(MaxAntennas + 1);
  localparam int unsigned TupleCountW = $clog2(MaxTuple + 1);
  localparam int unsigned BitW = $clog2(MaxBits);
  localparam int unsigned CtxW = $clog2(NumContexts);
  localparam int unsigned SlotW = $clog2(DefaultCfg.rob_depth);
  localparam int unsigned EngineW = $clog2(DefaultCfg.num_engines);
  localparam int unsigned PathW = $clog2(DefaultCfg.num_paths);

  // Job-level counts
  localparam int unsigned VecIdxW = 24;
  localparam int unsigned ChanIdxW = 24;
  localparam int unsigned BudgetW = 16;
  localparam int unsigned SeqW = 32;
  localparam int unsigned TagW = 16;
  localparam int unsigned StreamTagW = 8;

  // ---------------------------------------------------------------------------
  // Port widths
  // ---------------------------------------------------------------------------

  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  localparam int unsigned AxiAddrW = 64;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiLenW = 8;

  localparam int unsigned IngressDataW = 512;
  localparam int unsigned IngressUserW = 1 + StreamTagW;
  localparam int unsigned EgressDataW = 256;
  localparam int unsigned EgressKeepW = EgressDataW / 8;

  localparam int unsigned SampleW = 16;
  localparam int unsigned ComplexW = 2 * SampleW;
  localparam int unsigned AntennasPerBeat = IngressDataW / ComplexW;
  localparam int unsigned LlrW = 8;

  // ---------------------------------------------------------------------------
  // Fixed-point formats at unit boundaries (doc/preprocessing.rst, doc/linear_path.rst)
  // ---------------------------------------------------------------------------

  // R entries, r_ll and the corrected slicing scale e_ll: signed Q2.16
  localparam int unsigned RW = 18;
  localparam int unsigned RF = 16;
  // regularization weight w_ll: unsigned Q2.24
  localparam int unsigned WeightW = 26;
  localparam int unsigned WeightF = 24;
  // 1/r_ll: unsigned Q8.16
  localparam int unsigned InvRW = 24;
  localparam int unsigned InvRF = 16;
  // matched-filter output b: signed Q16.16
  localparam int unsigned BW = 32;
  localparam int unsigned BF = 16;
  // reduced received vector z: signed Q8.16
  localparam int unsigned ZW = 24;
  localparam int unsigned ZF = 16;
  // absolute partial and leaf metrics: unsigned Q24.16, exact for any input
  localparam int unsigned MetricW = 40;
  localparam int unsigned MetricF = 16;
  // sphere-clip distance C: unsigned Q8.16
  localparam int unsigned ClipW = 24;
  // a priori penalty of one bit, never saturated: unsigned Q15.16
  localparam int unsigned PenaltyW = 31;
  // extrinsic widening Wa, saturated: unsigned Q8.16
  localparam int unsigned WideningW = 24;
  // counter-minus-hypothesis differences up to C plus the widening: Q9.16
  localparam int unsigned DiffW = ClipW + 1;
  // a priori weight w per context: unsigned Q8.24 metric units per LLR LSB
  localparam int unsigned PriorWeightW = 32;
  localparam int unsigned PriorWeightF = 24;
  // largest a priori LLR magnitude of a vector
  localparam int unsigned LlrMagW = LlrW - 1;
  // LLR scale: unsigned mantissa times two to a signed exponent
  localparam int unsigned ScaleMantW = 16;
  localparam int unsigned ScaleExpW = 8;
  // channel block exponent
  localparam int unsigned BlockExpW = 6;
  // downlink solution w and precoder output before saturation
  localparam int unsigned WW = 24;
  localparam int unsigned WF = 16;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ModQpsk = 2'd0,
    Mod16Qam = 2'd1,
    Mod64Qam = 2'd2,
    Mod256Qam = 2'd3
  } mod_e;

  typedef enum logic {
    DirUplink = 1'b0,
    DirDownlink = 1'b1
  } dir_e;

  // Completion codes; on equal stop positions the lower code wins
  typedef enum logic [3:0] {
    CodeOk = 4'd0,
    CodeMalformed = 4'd1,
    CodeDescReadError = 4'd2,
    CodeChanReadError = 4'd3,
    CodePivot = 4'd4,
    CodeStreamTag = 4'd5,
    CodeStreamShort = 4'd6,
    CodeStreamLong = 4'd7,
    CodeAborted = 4'd8,
    CodePriorTag = 4'd9,
    CodePriorShort = 4'd10,
    CodePriorLong = 4'd11
  } code_e;

  // ---------------------------------------------------------------------------
  // External request and response structs
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbDataW-1:0] pwdata;
    logic [ApbDataW/8-1:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic pready;
    logic [ApbDataW-1:0] prdata;
    logic pslverr;
  } apb_rsp_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    logic [AxiLenW-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiDataW-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    axi_b_t b;
    logic b_valid;
    logic ar_ready;
    axi_r_t r;
    logic r_valid;
  } axi_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // TUSER of the ingress stream: start marker above the stream tag
  typedef struct packed {
    logic start;
    logic [StreamTagW-1:0] tag;
  } ingress_user_t;

  typedef struct packed {
    logic tvalid;
    logic [IngressDataW-1:0] tdata;
    logic tlast;
    ingress_user_t tuser;
  } ingress_req_t;

  typedef struct packed {logic tready;} ingress_rsp_t;

  typedef struct packed {
    logic tvalid;
    logic [EgressDataW-1:0] tdata;
    logic [EgressKeepW-1:0] tkeep;
    logic tlast;
    logic tuser;
  } egress_req_t;

  typedef struct packed {logic tready;} egress_rsp_t;

  // ---------------------------------------------------------------------------
  // Job constants, decoded from the descriptor and held for the whole job
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [TagW-1:0] tag;
    dir_e dir;
    logic [LayerCountW-1:0] layers;
    logic [AntennaCountW-1:0] antennas;
    mod_e [MaxLayers-1:0] mods;
    logic [TupleCountW-1:0] tuple;
    logic [VecIdxW-1:0] vectors;
    logic [15:0] group;
    logic [AxiAddrW-1:0] chan_base;
    logic [31:0] chan_stride;
    logic [31:0] n0;
    logic [31:0] rho;
    logic [15:0] llr_scale;
    logic [6:0] llr_clip;
    logic [BudgetW-1:0] base_budget;
    logic [BudgetW-1:0] credit_limit;
    logic [15:0] beta;
    logic [15:0] pivot_threshold;
    logic prior;
    logic posterior;
  } job_t;

  // Error event raised by a unit; the job unit keeps the smallest stop
  typedef struct packed {
    code_e code;
    logic [VecIdxW-1:0] stop;
    logic [VecIdxW-1:0] fault;
  } err_evt_t;

  // ---------------------------------------------------------------------------
  // DMA client channels
  // ---------------------------------------------------------------------------

  localparam int unsigned DmaBeatsW = 6;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [DmaBeatsW-1:0] beats;
  } dma_rd_req_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic err;
    logic last;
  } dma_rd_beat_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] addr;
    logic [AxiDataW-1:0] data;
  } dma_wr_req_t;

  typedef struct packed {logic err;} dma_wr_rsp_t;

  // ---------------------------------------------------------------------------
  // Context store
  // ---------------------------------------------------------------------------

  localparam int unsigned HRowW = AxiDataW;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [AntennaW-1:0] row;
    logic [HRowW-1:0] data;
  } h_wr_t;

  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [AntennaW-1:0] row;
  } h_rd_req_t;

  // Status of one context slot as seen by admission
  typedef struct packed {
    logic published;
    logic failed;
    logic [ChanIdxW-1:0] channel;
  } ctx_status_t;

  typedef struct packed {
    logic signed [RW-1:0] re;
    logic signed [RW-1:0] im;
  } r_cplx_t;

  // One level of a published context: row `level` of R (r[m] = r_level,m for
  // m > level, r[level].re = r_ll); every beat repeats the scalars, and the
  // beat with last set completes the publication
  typedef struct packed {
    logic [CtxW-1:0] ctx;
    logic [LayerW-1:0] level;
    logic last;
    r_cplx_t [MaxLayers-1:0] r;
    logic [InvRW-1:0] inv_r;
    logic [RW-1:0] e;
    logic [WeightW-1:0] w;
    mod_e mod;
    logic [LayerW-1:0] layer;
    logic signed [BlockExpW-1:0] block_exp;
    logic [ScaleMantW-1:0] scale_mant;
    logic signed [ScaleExpW-1:0] scale_exp;
    logic [ClipW-1:0] clip_dist;
    logic [PriorWeightW-1:0] prior_w;
    logic [15:0] beta;
  } ctx_bcast_t;

  // ---------------------------------------------------------------------------
  // Datapath transfers
  // ---------------------------------------------------------------------------

  // One ingress beat of an admitted vector
  typedef struct packed {
    logic [VecIdxW-1:0] seq;
    logic [CtxW-1:0] ctx;
    logic first;
    logic last;
    logic [IngressDataW-1:0] data;
  } vec_beat_t;

  typedef struct packed {
    logic signed [BW-1:0] re;
    logic signed [BW-1:0] im;
  } b_cplx_t;

  typedef struct packed {
    logic signed [ZW-1:0] re;
    logic signed [ZW-1:0] im;
  } z_cplx_t;

  typedef struct packed {
    logic signed [WW-1:0] re;
    logic signed [WW-1:0] im;
  } w_cplx_t;

  // Matched-filter output of one uplink vector, tree order
  typedef struct packed {
    logic [VecIdxW-1:0] seq;
    logic [CtxW-1:0] ctx;
    b_cplx_t [MaxLayers-1:0] b;
  } bvec_t;

  // Reduced received vector, tree order
  typedef struct packed {
    logic [VecIdxW-1:0] seq;
    logic [CtxW-1:0] ctx;
    z_cplx_t [MaxLayers-1:0] z;
  } zvec_t;

  // Downlink: solved vector w, tree order
  typedef struct packed {
    logic [VecIdxW-1:0] seq;
    logic [CtxW-1:0] ctx;
    w_cplx_t [MaxLayers-1:0] w;
  } wvec_t;

  // Hand-off of one vector to an engine path
  typedef struct packed {
    logic [VecIdxW-1:0] seq;
    logic [SlotW-1:0] slot;
    logic [CtxW-1:0] ctx;
    logic [BudgetW-1:0] cap;
    z_cplx_t [MaxLayers-1:0] z;
    logic [MaxBits-1:0][LlrW-1:0] la;
    logic [LlrMagW-1:0] a_max;
  } tse_start_t;

  // Result record beat: 16 bit entries in tree order, leaf level first
  localparam int unsigned ResultBitsPerBeat = 16;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [CtxW-1:0] ctx;
    logic [BudgetW-1:0] nodes;
    logic first;
    logic last;
    logic empty;
    logic [ResultBitsPerBeat-1:0] hyp;
    logic [ResultBitsPerBeat-1:0] has_counter;
    logic [ResultBitsPerBeat-1:0][DiffW-1:0] diff;
  } res_beat_t;

  // Soft-output write into a reorder slot, original layer order
  localparam int unsigned RobDataW = MaxBits * LlrW;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [BudgetW-1:0] credit;
    logic [RobDataW-1:0] llr;
  } rob_wr_t;

  // A priori LLRs of one vector for the slot store, original layer order
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [MaxBits-1:0][LlrW-1:0] la;
  } prior_wr_t;

  // One egress beat with its keep mask and end-of-vector flag
  typedef struct packed {
    logic [EgressDataW-1:0] data;
    logic [EgressKeepW-1:0] keep;
    logic last;
  } out_beat_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [3:0] bits_per_symbol(mod_e mod);
    unique case (mod)
      ModQpsk: return 4'd2;
      Mod16Qam: return 4'd4;
      Mod64Qam: return 4'd6;
      default: return 4'd8;
    endcase
  endfunction

endpackage
// verilator lint_on UNUSEDPARAM

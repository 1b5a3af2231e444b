// Control path definitions

package kur_ctrl_pkg;

  import kur_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegAbort = 12'h010;
  localparam logic [ApbAddrW-1:0] RegActiveSeq = 12'h014;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h024;
  localparam logic [ApbAddrW-1:0] RegDescBaseLo = 12'h040;
  localparam logic [ApbAddrW-1:0] RegDescBaseHi = 12'h044;
  localparam logic [ApbAddrW-1:0] RegDescSize = 12'h048;
  localparam logic [ApbAddrW-1:0] RegDescHead = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegDescTail = 12'h050;
  localparam logic [ApbAddrW-1:0] RegCplBaseLo = 12'h060;
  localparam logic [ApbAddrW-1:0] RegCplBaseHi = 12'h064;
  localparam logic [ApbAddrW-1:0] RegCplSize = 12'h068;
  localparam logic [ApbAddrW-1:0] RegCplHead = 12'h06C;
  localparam logic [ApbAddrW-1:0] RegCplTail = 12'h070;
  localparam logic [ApbAddrW-1:0] RegJobsDone = 12'h080;
  localparam logic [ApbAddrW-1:0] RegJobsFailed = 12'h084;
  localparam logic [ApbAddrW-1:0] RegVectorsOut = 12'h088;
  localparam logic [ApbAddrW-1:0] RegNodes = 12'h08C;
  localparam logic [ApbAddrW-1:0] RegSaturated = 12'h090;

  localparam logic [ApbDataW-1:0] IdValue = 32'h4B55_524D;
  localparam logic [ApbDataW-1:0] VersionValue = 32'h0001_0001;

  // Register fields
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusFetchedBit = 1;
  localparam int unsigned StatusCplFullBit = 2;
  localparam int unsigned AbortRequestBit = 31;
  localparam int unsigned IrqDoneBit = 0;
  localparam int unsigned IrqFailedBit = 1;
  localparam int unsigned IrqCplWrErrBit = 2;
  localparam int unsigned IrqW = 3;

  localparam int unsigned RingIdxW = 16;
  localparam int unsigned AbortSeqW = 16;
  localparam int unsigned CounterW = 32;

  // Ring entry sizes as address shifts
  localparam int unsigned DescShift = 6;
  localparam int unsigned CplShift = 5;

  // ---------------------------------------------------------------------------
  // Descriptor layout, bit offsets into the 512-bit descriptor
  // ---------------------------------------------------------------------------

  localparam int unsigned DescBeats = 2;
  localparam int unsigned DescW = DescBeats * AxiDataW;

  localparam int unsigned DescTagLsb = 8 * 'h00;
  localparam int unsigned DescFlagsLsb = 8 * 'h02;
  localparam int unsigned DescLayersLsb = 8 * 'h03;
  localparam int unsigned DescAntennasLsb = 8 * 'h04;
  localparam int unsigned DescTupleLsb = 8 * 'h05;
  localparam int unsigned DescModsLsb = 8 * 'h06;
  localparam int unsigned DescVectorsLsb = 8 * 'h08;
  localparam int unsigned DescGroupLsb = 8 * 'h0C;
  localparam int unsigned DescReserved0ELsb = 8 * 'h0E;
  localparam int unsigned DescChanBaseLsb = 8 * 'h10;
  localparam int unsigned DescChanStrideLsb = 8 * 'h18;
  localparam int unsigned DescN0Lsb = 8 * 'h1C;
  localparam int unsigned DescRhoLsb = 8 * 'h20;
  localparam int unsigned DescLlrScaleLsb = 8 * 'h24;
  localparam int unsigned DescLlrClipLsb = 8 * 'h26;
  localparam int unsigned DescReserved27Lsb = 8 * 'h27;
  localparam int unsigned DescBaseBudgetLsb = 8 * 'h28;
  localparam int unsigned DescCreditLimitLsb = 8 * 'h2A;
  localparam int unsigned DescBetaLsb = 8 * 'h2C;
  localparam int unsigned DescPivotLsb = 8 * 'h2E;
  localparam int unsigned DescReserved30Lsb = 8 * 'h30;
  localparam int unsigned DescReserved30W = 8 * 16;

  localparam int unsigned DescFlagsDirBit = 0;
  localparam int unsigned DescFlagsPriorBit = 1;
  localparam int unsigned DescFlagsPosteriorBit = 2;
  localparam int unsigned DescFlagsReservedLsb = 3;
  localparam int unsigned MaxVectors = (1 << VecIdxW) - 1;
  localparam int unsigned MinAntennas = 8;
  localparam int unsigned MaxLlrClip = 127;

  // ---------------------------------------------------------------------------
  // Completion record, one 256-bit beat
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [63:0] reserved;
    logic [31:0] saturated;
    logic [31:0] nodes;
    logic [31:0] emitted;
    logic [31:0] fault;
    logic [7:0] flags;
    logic [7:0] code;
    logic [TagW-1:0] tag;
    logic [SeqW-1:0] seq;
  } cpl_record_t;

  localparam int unsigned CplFlagsDirBit = 0;
  localparam int unsigned CplFlagsPriorBit = 1;
  localparam int unsigned CplFlagsPosteriorBit = 2;

  // ---------------------------------------------------------------------------
  // Register unit to job unit
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic enable;
    logic [AxiAddrW-1:0] desc_base;
    logic [RingIdxW-1:0] desc_size;
    logic [RingIdxW-1:0] desc_head;
    logic [RingIdxW-1:0] desc_tail;
    logic [SeqW-1:0] next_seq;
    logic [AxiAddrW-1:0] cpl_base;
    logic [RingIdxW-1:0] cpl_size;
    logic [RingIdxW-1:0] cpl_head;
    logic [RingIdxW-1:0] cpl_tail;
    logic abort_valid;
    logic [AbortSeqW-1:0] abort_seq;
  } regs_to_job_t;

  // Job unit to register unit. desc_advance moves DESC_HEAD and the sequence
  // number on by one; cpl_valid reports the end of a completion write.
  typedef struct packed {
    logic busy;
    logic fetched;
    logic cpl_full;
    logic [SeqW-1:0] active_seq;
    logic desc_advance;
    logic cpl_valid;
    logic cpl_err;
    code_e cpl_code;
    logic vector_out;
    logic nodes_valid;
    logic [BudgetW-1:0] nodes_used;
    logic sat_valid;
    logic [5:0] sat_count;
  } job_to_regs_t;

endpackage

// Adagrad engine package

package bzt_ada_pkg;

  import bzt_pkg::*;
  import bzt_fp_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  // State store words. Smaller builds leave the upper address bits at zero.
  localparam int unsigned MaxStateRows = 262_144;
  localparam int unsigned LayoutStateRows = 1_024;

  // Row server's credit start counts, equal to the cache's sizes
  localparam int unsigned AdaDefaultReqCredits = ReqQueueDepth;
  localparam int unsigned AdaDefaultPayCredits = PayloadRows;

  // Upstream credits, as the cache presents them to its host
  localparam int unsigned AdaIntakeDepth = ReqQueueDepth;
  localparam int unsigned AdaPendingRows = PayloadRows;

  // Gradient buffer: rows not yet admitted, then admitted rows held until
  // scale has read them. AdaAdmittedRows is also the number of pipeline
  // places and the depth of the scalar queue.
  localparam int unsigned AdaAdmittedRows = 40;
  localparam int unsigned AdaBufferRows = AdaPendingRows + AdaAdmittedRows;

  localparam int unsigned AdaFlightDepth = 64;
  localparam int unsigned AdaScalarDepth = AdaAdmittedRows;
  localparam int unsigned AdaPayQueueBeats = 16;
  // A beat bank takes one payload write a frame and is never read two cycles
  // running, so one queued write is enough
  localparam int unsigned AdaBankQueueDepth = 1;

  // Upstream response credits held, saturating as in the cache
  localparam int unsigned AdaRspCreditMax = 255;

  // State word: FP32 value and SECDED check bits
  localparam int unsigned StateDataW = 32;
  localparam int unsigned StateCheckW = 7;
  localparam int unsigned StateCodeW = StateDataW + StateCheckW;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  localparam int unsigned AdaFp32W = $bits(fp32_t);
  localparam int unsigned AdaBf16W = $bits(bf16_t);
  localparam int unsigned AdaLanes = DataW / AdaBf16W;
  localparam int unsigned AdaFp32PerBeat = DataW / AdaFp32W;
  localparam int unsigned AdaBf16PerBeat = DataW / AdaBf16W;

  // Sum of squares: five levels inside a beat, two across the four beats
  localparam int unsigned BeatTreeLevels = $clog2(AdaLanes);
  localparam int unsigned RowTreeLevels = $clog2(BeatsPerRow);

  // G = S x 2^-6 for 64 FP32 elements, S x 2^-7 for 128 BF16 elements
  localparam fp32_t GScaleFp32 = 32'h3C80_0000;
  localparam fp32_t GScaleBf16 = 32'h3C00_0000;

  // ---------------------------------------------------------------------------
  // Frame and latencies
  // ---------------------------------------------------------------------------

  // Updates are admitted only in phase 0 of a free-running four-cycle frame,
  // so that every bank and state port access falls in a fixed phase.
  localparam int unsigned FrameCycles = SlotCycles;
  localparam int unsigned FramePhaseW = $clog2(FrameCycles);

  // Shared leaves: operands to registered product or sum
  localparam int unsigned AdaMulLatency = 4;
  localparam int unsigned AdaAddLatency = 3;

  // Cycles after admission A. Beat b of a stepped update is read from bank b
  // in A + 1 + b and is on norm's input in A + 2 + b.
  localparam int unsigned AdmitToBankRead = 1;
  localparam int unsigned AdmitToNormBeat = AdmitToBankRead + 1;

  // Squares, tree inside each beat, wait for beat 3, two tree levels across
  // beats, scale to G
  localparam int unsigned AdmitToG = AdmitToNormBeat + AdaMulLatency +
      BeatTreeLevels * AdaAddLatency + (BeatsPerRow - 1) + RowTreeLevels * AdaAddLatency +
      AdaMulLatency;

  // State step around G in cycle T = A + AdmitToG: read in T - 3, word
  // registered for T - 1, decoded and picked into a register for T, add in T
  // to T + 2, new value registered for T + 3 (to rate), check bits
  // registered and word written in T + 4.
  localparam int unsigned AdmitToStateRead = AdmitToG - 3;
  localparam int unsigned AdmitToRate = AdmitToG + AdaAddLatency;
  localparam int unsigned AdmitToStateWrite = AdmitToRate + 1;

  // Rate unit, valid_i to valid_o: square root 14, add 3, divide 16
  localparam int unsigned RateLatency = 33;

  // Scale reads beat b of a row in a cycle of phase ScaleReadPhase + b, so
  // that its reads never meet norm's (phase AdmitToBankRead + b) in a bank.
  localparam int unsigned ScaleReadPhase = 3;

  // Bank read request to scaled beat: read, multiply, BF16 rounding
  localparam int unsigned AdaScaleLatency = 1 + AdaMulLatency + 1;

  // A fence waits this long after admission stops before it uses the state
  // port, which covers the state write of the last update admitted.
  localparam int unsigned FenceDrainCycles = AdmitToStateWrite;

  // Limits measured at the ports
  localparam int unsigned LookupLatencyLimit = 6;
  localparam int unsigned UpdateLatencyLimit = 128;
  localparam int unsigned HoldCyclesRework = 150;

  // ---------------------------------------------------------------------------
  // Widths and basic types
  // ---------------------------------------------------------------------------

  localparam int unsigned StateAddrW = $clog2(MaxStateRows);
  localparam int unsigned StateCountW = StateAddrW + 1;
  localparam int unsigned BufRowW = $clog2(AdaBufferRows);
  localparam int unsigned AdaCreditCountW = 8;
  localparam int unsigned PlaceCountW = $clog2(AdaAdmittedRows + 1);
  localparam int unsigned FlightCountW = $clog2(AdaFlightDepth + 1);
  localparam int unsigned PayPlaceCountW = $clog2(AdaPayQueueBeats + 1);
  // Responses owed by the row server, paid from upstream response credits
  localparam int unsigned OutstandingW = $clog2(AdaRspCreditMax + 1);

  typedef logic [StateAddrW-1:0] state_addr_t;
  typedef logic [StateCountW-1:0] state_count_t;
  typedef logic [BufRowW-1:0] buf_row_t;
  typedef logic [FramePhaseW-1:0] frame_phase_t;
  typedef logic [StateDataW-1:0] state_data_t;
  typedef logic [StateCodeW-1:0] state_code_t;

  // What an admitted request does. STEP is an update of a table with
  // Adagrad whose row has a state word, RAW an update of a table without
  // Adagrad, RANGE an update of a table with Adagrad whose row is at or
  // above the table's state row count.
  typedef enum logic [1:0] {
    ADA_KIND_LOOKUP = 2'd0,
    ADA_KIND_STEP   = 2'd1,
    ADA_KIND_RAW    = 2'd2,
    ADA_KIND_RANGE  = 2'd3
  } ada_kind_e;

  // ---------------------------------------------------------------------------
  // Settings from csr
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic         adagrad;
    format_e      format;
    state_addr_t  state_base;
    state_count_t state_rows;
  } ada_table_cfg_t;

  // ---------------------------------------------------------------------------
  // Admission: intake to issue, state and norm
  // ---------------------------------------------------------------------------

  // Flight queue entry, one per admitted request, in admission order
  typedef struct packed {
    logic      valid;
    ada_kind_e kind;
    tag_t      tag;
    table_t    table_id;
    row_t      row;
  } ada_flight_t;

  // Admitted update (STEP, RAW or RANGE) to state. lr and eps are the
  // values in force at admission. addr is valid for STEP only.
  typedef struct packed {
    logic        valid;
    ada_kind_e   kind;
    format_e     format;
    buf_row_t    buf_row;
    state_addr_t addr;
    fp32_t       lr;
    fp32_t       eps;
    tag_t        tag;
    table_t      table_id;
    row_t        row;
  } ada_admit_t;

  // Gradient beat of a STEP update into norm. The data comes on a separate
  // data_t link straight from the bank RAM in the same cycle.
  typedef struct packed {
    logic    valid;
    beat_t   beat;
    format_e format;
  } ada_norm_beat_t;

  // Mean square of a STEP update's gradient, norm to state
  typedef struct packed {
    logic  valid;
    fp32_t value;
  } ada_g_t;

  // ---------------------------------------------------------------------------
  // State step, rate and scale
  // ---------------------------------------------------------------------------

  // Sideband carried through the rate unit. status is OKAY, POISON (state
  // word uncorrectable or forwarded poisoned) or DECERR (RANGE).
  typedef struct packed {
    ada_kind_e kind;
    status_e   status;
    format_e   format;
    buf_row_t  buf_row;
  } ada_side_t;

  localparam int unsigned AdaSideW = $bits(ada_side_t);

  // State to the rate unit, one per admitted update, AdmitToRate after A
  typedef struct packed {
    logic      valid;
    fp32_t     m;
    fp32_t     lr;
    fp32_t     eps;
    ada_side_t side;
  } ada_rate_in_t;

  // Rate unit to scale, RateLatency after its input
  typedef struct packed {
    logic      valid;
    fp32_t     k;
    ada_side_t side;
  } ada_rate_out_t;

  // Gradient buffer read by scale, data one cycle later
  typedef struct packed {
    logic     valid;
    buf_row_t buf_row;
    beat_t    beat;
  } ada_grad_rd_t;

  // Scale to issue's payload queue. A forwarded update gives four beats with
  // own clear. An update answered by the engine gives one entry with own set,
  // its status and no data.
  typedef struct packed {
    logic    valid;
    logic    own;
    status_e status;
    beat_t   beat;
    data_t   data;
  } ada_pay_t;

  // ---------------------------------------------------------------------------
  // Issue and responses
  // ---------------------------------------------------------------------------

  // One request forwarded downstream. stepped marks a STEP update, whose
  // error responses rsp counts and logs.
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic stepped;
  } ada_fwd_t;

  // A response the engine makes itself, one beat of zero data
  typedef struct packed {
    logic    valid;
    tag_t    tag;
    status_e status;
  } ada_own_rsp_t;

  // ---------------------------------------------------------------------------
  // State commands
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    STATE_OP_NONE  = 2'd0,
    STATE_OP_INIT  = 2'd1,
    STATE_OP_READ  = 2'd2,
    STATE_OP_WRITE = 2'd3
  } state_op_e;

  // csr to state. INIT writes data to count words from addr, READ and WRITE
  // access the word at addr.
  typedef struct packed {
    logic         valid;
    state_op_e    op;
    state_addr_t  addr;
    state_count_t count;
    state_data_t  data;
  } ada_state_cmd_t;

  // state to csr when a command ends. The read fields are valid for READ.
  typedef struct packed {
    logic        valid;
    state_data_t rdata;
    logic        corrected;
    logic        uncorrectable;
  } ada_state_done_t;

  // ---------------------------------------------------------------------------
  // Status, counters and errors to csr
  // ---------------------------------------------------------------------------

  // Issue's part of STATUS, as at the start of the cycle
  typedef struct packed {
    logic                       idle;
    logic [AdaCreditCountW-1:0] req_credits;
    logic [AdaCreditCountW-1:0] pay_credits;
    logic [AdaCreditCountW-1:0] rsp_credits;
  } ada_issue_status_t;

  typedef enum logic [2:0] {
    ACTR_LOOKUPS     = 3'd0,
    ACTR_UPDATES     = 3'd1,
    ACTR_RAW_UPDATES = 3'd2,
    ACTR_OWN_RSPS    = 3'd3,
    ACTR_ROW_ERRORS  = 3'd4,
    ACTR_STALLS      = 3'd5
  } ada_counter_e;

  localparam int unsigned AdaNumCounters = 6;

  typedef enum logic [3:0] {
    ADA_ERR_NONE          = 4'd0,
    ADA_ERR_STATE_POISON  = 4'd1,
    ADA_ERR_STATE_RANGE   = 4'd2,
    ADA_ERR_ROW_POISON    = 4'd3,
    ADA_ERR_ROW_DECERR    = 4'd4,
    ADA_ERR_RSP_STRAY     = 4'd5,
    ADA_ERR_NO_CREDIT     = 4'd6,
    ADA_ERR_NO_PAY_CREDIT = 4'd7,
    ADA_ERR_REQ_TENANT    = 4'd8,
    ADA_ERR_PAY_TENANT    = 4'd9,
    ADA_ERR_TENANT        = 4'd10,
    ADA_ERR_CREDIT_SURPLUS = 4'd11
  } ada_err_e;

  // Fields not named by the event's code are zero
  typedef struct packed {
    logic     valid;
    ada_err_e code;
    tag_t     tag;
    table_t   table_id;
    row_t     row;
  } ada_err_evt_t;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets on APB)
  // ---------------------------------------------------------------------------

  localparam logic [ApbAddrW-1:0] AdaRegId = 12'h000;
  localparam logic [ApbAddrW-1:0] AdaRegConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] AdaRegIrqStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AdaRegIrqEnable = 12'h00C;
  localparam logic [ApbAddrW-1:0] AdaRegCtrl = 12'h010;
  localparam logic [ApbAddrW-1:0] AdaRegTenant = 12'h014;
  localparam logic [ApbAddrW-1:0] AdaRegStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] AdaRegLr = 12'h020;
  localparam logic [ApbAddrW-1:0] AdaRegEps = 12'h024;
  localparam logic [ApbAddrW-1:0] AdaRegErrStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] AdaRegErrRow = 12'h034;
  localparam logic [ApbAddrW-1:0] AdaRegErrCount = 12'h038;
  localparam logic [ApbAddrW-1:0] AdaRegErrClear = 12'h03C;
  localparam logic [ApbAddrW-1:0] AdaRegStateCmd = 12'h040;
  localparam logic [ApbAddrW-1:0] AdaRegStateAddr = 12'h044;
  localparam logic [ApbAddrW-1:0] AdaRegStateWdata = 12'h048;
  localparam logic [ApbAddrW-1:0] AdaRegStateRdata = 12'h04C;
  localparam logic [ApbAddrW-1:0] AdaRegStateStatus = 12'h050;
  localparam logic [ApbAddrW-1:0] AdaRegStateInit = 12'h054;
  localparam logic [ApbAddrW-1:0] AdaRegEccCorrected = 12'h058;

  // Counters in ada_counter_e order
  localparam logic [ApbAddrW-1:0] AdaRegCounterBase = 12'h080;
  localparam int unsigned AdaCounterStride = 4;

  // Table n's registers at AdaRegTableBase + n x AdaTableStride
  localparam logic [ApbAddrW-1:0] AdaRegTableBase = 12'h400;
  localparam int unsigned AdaTableStride = 16;
  localparam logic [ApbAddrW-1:0] AdaRegTableCtrl = 12'h0;
  localparam logic [ApbAddrW-1:0] AdaRegTableStateBase = 12'h4;
  localparam logic [ApbAddrW-1:0] AdaRegTableStateRows = 12'h8;

  localparam logic [ApbDataW-1:0] AdaIdValue = 32'h425A_4144;

  // Field positions
  localparam int unsigned AdaConfigTenantsLsb = 4;
  localparam int unsigned AdaConfigReqCreditsLsb = 8;
  localparam int unsigned AdaConfigPayCreditsLsb = 16;
  localparam int unsigned AdaConfigLog2StateRowsLsb = 24;

  localparam int unsigned AdaIrqError = 0;
  localparam int unsigned AdaIrqStateDone = 1;
  localparam int unsigned AdaIrqBits = 2;

  localparam int unsigned AdaStatusIdle = 0;
  localparam int unsigned AdaStatusFence = 1;
  localparam int unsigned AdaStatusReqCreditsLsb = 8;
  localparam int unsigned AdaStatusPayCreditsLsb = 16;
  localparam int unsigned AdaStatusRspCreditsLsb = 24;

  localparam int unsigned AdaErrStatusValid = 0;
  localparam int unsigned AdaErrStatusOverflow = 1;
  localparam int unsigned AdaErrStatusCodeLsb = 4;
  localparam int unsigned AdaErrStatusTagLsb = 8;
  localparam int unsigned AdaErrStatusTableLsb = 16;

  localparam int unsigned AdaStateCmdOpLsb = 0;
  localparam int unsigned AdaStateCmdTableLsb = 8;

  localparam int unsigned AdaStateStatusBusy = 0;
  localparam int unsigned AdaStateStatusCorrected = 1;
  localparam int unsigned AdaStateStatusUncorrectable = 2;

  localparam int unsigned AdaTableCtrlAdagrad = 0;
  localparam int unsigned AdaTableCtrlFormat = 1;

endpackage

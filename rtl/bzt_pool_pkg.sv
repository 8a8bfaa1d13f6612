// Pooling engine package

package bzt_pool_pkg;

  import bzt_pkg::*;
  import bzt_fp_pkg::*;

  // Pass on the lane names that the engine's modules and testbenches use
  export bzt_fp_pkg::Fp32W;
  export bzt_fp_pkg::Bf16W;
  export bzt_fp_pkg::fp32_t;
  export bzt_fp_pkg::bf16_t;
  export bzt_fp_pkg::Fp32PosZero;
  export bzt_fp_pkg::Fp32NegZero;
  export bzt_fp_pkg::Fp32QuietNan;
  export bzt_fp_pkg::Bf16QuietNan;
  export bzt_fp_pkg::MulLatency;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  // Full size. The slot id is the 7-bit row tag, and smaller builds leave its
  // upper bits at zero.
  localparam int unsigned MaxSlots = 128;
  localparam int unsigned LayoutSlots = 32;

  // Credit start counts, equal to the cache's request queue and payload rows
  // per tenant
  localparam int unsigned DefaultReqCredits = ReqQueueDepth;
  localparam int unsigned DefaultPayCredits = PayloadRows;

  // Fixed sizes in every build
  localparam int unsigned IntakeDepth = 8;
  localparam int unsigned GradRows = 4;
  localparam int unsigned PayQueueBeats = 16;
  localparam int unsigned OutQueueBeats = 20;
  localparam int unsigned BankQueueDepth = 2;

  // ---------------------------------------------------------------------------
  // Lanes and latencies
  // ---------------------------------------------------------------------------

  localparam int unsigned PoolLanes = DataW / Bf16W;
  localparam int unsigned Fp32PerBeat = DataW / Fp32W;
  localparam int unsigned Bf16PerBeat = DataW / Bf16W;

  // Add lane of the cache's accumulator, counted up to the accumulator
  // register. It must stay below SlotCycles, the distance between two adds
  // into one accumulator.
  localparam int unsigned AddLatency = 3;

  // Drain beat to mac result
  localparam int unsigned MacLatency = MulLatency + AddLatency;

  // Gradient read request to scaled beat: buffer read, multiply, BF16 rounding
  localparam int unsigned ScaleLatency = 1 + MulLatency + 1;

  // ---------------------------------------------------------------------------
  // Widths and basic types
  // ---------------------------------------------------------------------------

  localparam int unsigned SlotW = TagW;
  localparam int unsigned SlotCountW = $clog2(MaxSlots + 1);
  localparam int unsigned BagIdW = 16;
  localparam int unsigned CreditCountW = 8;
  localparam int unsigned GradRowCountW = $clog2(GradRows + 1);

  typedef logic [SlotW-1:0] slot_id_t;
  typedef logic [BagIdW-1:0] bag_id_t;
  typedef logic [PoolLanes-1:0][Fp32W-1:0] lanes_t;

  typedef enum logic {
    DIR_FORWARD  = 1'b0,
    DIR_BACKWARD = 1'b1
  } direction_e;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  // Index entry, one per beat of the index port. Reserved bits are ignored.
  typedef struct packed {
    bag_id_t    bag_id;
    logic [5:0] reserved_flags;
    logic       empty;
    direction_e direction;
    logic [1:0] reserved_table;
    table_t     table_id;
    logic [3:0] reserved_row;
    row_t       row;
    fp32_t      weight;
  } pool_entry_t;

  localparam int unsigned EntryW = $bits(pool_entry_t);

  // Output TUSER, every field valid on every beat
  typedef struct packed {
    bag_id_t    bag_id;
    direction_e direction;
    status_e    status;
  } pool_out_user_t;

  localparam int unsigned OutUserW = $bits(pool_out_user_t);

  // ---------------------------------------------------------------------------
  // Entries and slots
  // ---------------------------------------------------------------------------

  // What an entry sends on the row port. KIND_NONE is an empty or refused
  // entry, whose slot is complete at allocation.
  typedef enum logic [1:0] {
    KIND_NONE   = 2'd0,
    KIND_LOOKUP = 2'd1,
    KIND_UPDATE = 2'd2
  } entry_kind_e;

  // Framed entry from cmd to issue, and the slot record issue writes into
  // rob at allocation. format and direction are the bag's. status is DECERR
  // for a refused entry and OKAY otherwise.
  typedef struct packed {
    entry_kind_e kind;
    table_t      table_id;
    row_t        row;
    fp32_t       weight;
    format_e     format;
    direction_e  direction;
    logic        first;
    logic        last;
    bag_id_t     bag_id;
    status_e     status;
  } pool_cmd_t;

  typedef struct packed {
    logic      valid;
    slot_id_t  slot;
    pool_cmd_t entry;
  } pool_alloc_t;

  typedef enum logic [1:0] {
    SLOT_FREE     = 2'd0,
    SLOT_ISSUED   = 2'd1,
    SLOT_COMPLETE = 2'd2
  } slot_state_e;

  // Per-slot status in rob flops. status is the worst of the entry's own
  // status and its response's.
  typedef struct packed {
    slot_state_e state;
    entry_kind_e kind;
    status_e     status;
  } slot_status_t;

  // ---------------------------------------------------------------------------
  // Data path
  // ---------------------------------------------------------------------------

  // Gradient buffer read (issue to cmd), data one cycle later
  typedef struct packed {
    logic  valid;
    beat_t beat;
  } pool_grad_rd_t;

  // Beat of a gradient row, a scaled payload or a queued output
  typedef struct packed {
    logic  valid;
    beat_t beat;
    data_t data;
  } pool_beat_t;

  // Scale command (issue to scale), in the cycle of the gradient read
  typedef struct packed {
    logic    valid;
    beat_t   beat;
    fp32_t   weight;
    format_e format;
  } pool_scale_t;

  // Drain beat (rob to mac). Every slot drains as four beats in consecutive
  // cycles. data is valid with has_data, and status is the bag's, valid on
  // the beats of the bag's last slot.
  typedef struct packed {
    logic       valid;
    beat_t      beat;
    logic       has_data;
    data_t      data;
    fp32_t      weight;
    format_e    format;
    direction_e direction;
    logic       first;
    logic       last;
    bag_id_t    bag_id;
    status_e    status;
  } pool_drain_t;

  // Finished beat of a bag (mac to out). A forward bag gives four, with the
  // FP32 accumulators of every lane. A backward bag gives one, beat 0, whose
  // lanes are zero.
  typedef struct packed {
    logic       valid;
    beat_t      beat;
    format_e    format;
    direction_e direction;
    bag_id_t    bag_id;
    status_e    status;
    lanes_t     lanes;
  } pool_result_t;

  // ---------------------------------------------------------------------------
  // Counters and errors to csr
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    PCTR_FWD_BAGS = 3'd0,
    PCTR_BWD_BAGS = 3'd1,
    PCTR_ROWS     = 3'd2,
    PCTR_UPDATES  = 3'd3,
    PCTR_ERR_BAGS = 3'd4,
    PCTR_STALLS   = 3'd5
  } pool_counter_e;

  localparam int unsigned PoolNumCounters = 6;

  typedef enum logic [3:0] {
    POOL_ERR_NONE           = 4'd0,
    POOL_ERR_ROW_POISON     = 4'd1,
    POOL_ERR_ROW_DECERR     = 4'd2,
    POOL_ERR_FORMAT         = 4'd3,
    POOL_ERR_DIRECTION      = 4'd4,
    POOL_ERR_BACKWARD       = 4'd5,
    POOL_ERR_RSP_TAG        = 4'd6,
    POOL_ERR_RSP_LENGTH     = 4'd7,
    POOL_ERR_RSP_OPCODE     = 4'd8,
    POOL_ERR_TENANT         = 4'd9,
    POOL_ERR_CREDIT_SURPLUS = 4'd10
  } pool_err_e;

  // Fields not named by the event's code are zero
  typedef struct packed {
    logic      valid;
    pool_err_e code;
    slot_id_t  tag;
    table_t    table_id;
    row_t      row;
    bag_id_t   bag_id;
  } pool_err_evt_t;

  // Engine state for STATUS and the tenant write check (issue to csr)
  typedef struct packed {
    logic                    idle;
    logic [SlotCountW-1:0]   slots;
    logic [CreditCountW-1:0] req_credits;
    logic [CreditCountW-1:0] pay_credits;
  } pool_status_t;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets on APB)
  // ---------------------------------------------------------------------------

  localparam logic [ApbAddrW-1:0] PoolRegId = 12'h000;
  localparam logic [ApbAddrW-1:0] PoolRegConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] PoolRegIrqStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] PoolRegIrqEnable = 12'h00C;
  localparam logic [ApbAddrW-1:0] PoolRegCtrl = 12'h010;
  localparam logic [ApbAddrW-1:0] PoolRegTenant = 12'h014;
  localparam logic [ApbAddrW-1:0] PoolRegStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] PoolRegFormatLo = 12'h020;
  localparam logic [ApbAddrW-1:0] PoolRegFormatHi = 12'h024;
  localparam logic [ApbAddrW-1:0] PoolRegErrStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] PoolRegErrRow = 12'h034;
  localparam logic [ApbAddrW-1:0] PoolRegErrBag = 12'h038;
  localparam logic [ApbAddrW-1:0] PoolRegErrCount = 12'h03C;
  localparam logic [ApbAddrW-1:0] PoolRegErrClear = 12'h040;

  // Counters in pool_counter_e order
  localparam logic [ApbAddrW-1:0] PoolRegCounterBase = 12'h080;
  localparam int unsigned PoolCounterStride = 4;

  localparam logic [31:0] PoolIdValue = 32'h425A_504C;

endpackage

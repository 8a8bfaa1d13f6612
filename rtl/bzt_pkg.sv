// Bizerte-ERC shared package

package bzt_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  // Full size. Structs are sized for these, and smaller builds leave the
  // upper bits of ids at zero.
  localparam int unsigned MaxTenants = 8;
  localparam int unsigned NumTables = 64;
  localparam int unsigned MaxSets = 256;
  localparam int unsigned NumWays = 16;
  localparam int unsigned MaxMshrs = 64;
  localparam int unsigned MaxRespRows = 64;
  localparam int unsigned NumWbEntries = 16;
  localparam int unsigned MaxTrackers = 64;
  localparam int unsigned ReqQueueDepth = 16;
  localparam int unsigned PayloadRows = 8;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BeatsPerRow = 4;

  // Layout size
  localparam int unsigned LayoutTenants = 4;
  localparam int unsigned LayoutSets = 32;
  localparam int unsigned LayoutMshrs = 16;
  localparam int unsigned LayoutRespRows = 16;
  localparam int unsigned LayoutTrackers = 16;

  // Poison store, two keys per tenant at full size
  localparam int unsigned NumPoisonEntries = 16;

  // Slot length in cycles
  localparam int unsigned SlotCycles = 4;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  localparam int unsigned TenantW = $clog2(MaxTenants);
  localparam int unsigned TableW = $clog2(NumTables);
  localparam int unsigned RowW = 28;
  localparam int unsigned KeyW = TableW + RowW;
  localparam int unsigned TagW = 7;
  localparam int unsigned AddrW = 40;
  localparam int unsigned RowAddrW = AddrW - 8;
  localparam int unsigned RowCountW = RowW + 1;
  localparam int unsigned SetW = $clog2(MaxSets);
  localparam int unsigned WayW = $clog2(NumWays);
  localparam int unsigned MshrIdW = $clog2(MaxMshrs);
  localparam int unsigned RidW = $clog2(MaxRespRows);
  localparam int unsigned WbIdW = $clog2(NumWbEntries);
  localparam int unsigned TrkIdW = $clog2(MaxTrackers);
  localparam int unsigned BeatW = $clog2(BeatsPerRow);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned DataW = 512;
  localparam int unsigned WordW = 64;
  localparam int unsigned EccW = 8;
  localparam int unsigned CodeW = WordW + EccW;
  localparam int unsigned WordsPerBeat = DataW / WordW;
  localparam int unsigned BankDataW = WordsPerBeat * CodeW;
  localparam int unsigned RrpvW = 2;
  localparam int unsigned WeightW = 4;
  localparam int unsigned QuotaW = 8;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned FpLanes = 16;

  // Sketch: 4 rows of 16K 4-bit counters, 1,024 words of 16 counters each
  localparam int unsigned SketchRows = 4;
  localparam int unsigned SketchCounterW = 4;
  localparam int unsigned SketchCountersPerWord = 16;
  localparam int unsigned SketchWords = 1024;
  localparam int unsigned SketchWordIdxW = $clog2(SketchWords);
  localparam int unsigned SketchIdxW = $clog2(SketchWords * SketchCountersPerWord);
  localparam int unsigned SketchLog2W = 4;
  localparam int unsigned SketchWordW = SketchCountersPerWord * SketchCounterW + 1;
  localparam int unsigned AgingWindowW = 24;

  // ---------------------------------------------------------------------------
  // Basic types
  // ---------------------------------------------------------------------------

  typedef logic [TenantW-1:0] tenant_t;
  typedef logic [TableW-1:0] table_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [RowAddrW-1:0] row_addr_t;
  typedef logic [RowCountW-1:0] row_count_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [NumWays-1:0] way_mask_t;
  typedef logic [MshrIdW-1:0] mshr_id_t;
  typedef logic [RidW-1:0] rid_t;
  typedef logic [WbIdW-1:0] wb_id_t;
  typedef logic [TrkIdW-1:0] trk_id_t;
  typedef logic [BeatW-1:0] beat_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [DataW-1:0] data_t;
  typedef logic [RrpvW-1:0] rrpv_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [QuotaW-1:0] quota_t;
  typedef logic [SketchIdxW-1:0] sketch_idx_t;
  typedef logic [SketchWordIdxW-1:0] sketch_word_idx_t;
  typedef logic [SketchCounterW-1:0] sketch_count_t;
  typedef logic [AxiIdW-1:0] axi_id_t;

  typedef struct packed {
    table_t table_id;
    row_t   row;
  } key_t;

  typedef enum logic {
    OP_LOOKUP = 1'b0,
    OP_UPDATE = 1'b1
  } opcode_e;

  typedef enum logic [1:0] {
    ST_OKAY   = 2'd0,
    ST_POISON = 2'd1,
    ST_DECERR = 2'd2
  } status_e;

  typedef enum logic {
    FMT_FP32 = 1'b0,
    FMT_BF16 = 1'b1
  } format_e;

  // ---------------------------------------------------------------------------
  // Host ports
  // ---------------------------------------------------------------------------

  typedef struct packed {
    tenant_t tenant;
    table_t  table_id;
    row_t    row;
    tag_t    tag;
    opcode_e opcode;
  } req_t;

  // Response TUSER. The status field is valid on the last beat only.
  typedef struct packed {
    tag_t    tag;
    opcode_e opcode;
    status_e status;
  } rsp_user_t;

  localparam int unsigned RspUserW = $bits(rsp_user_t);

  // ---------------------------------------------------------------------------
  // Configuration from csr
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic       enable;
    format_e    format;
    tenant_t    owner;
    row_addr_t  base;
    row_count_t row_count;
  } descriptor_t;

  typedef struct packed {
    quota_t min;
    quota_t cap;
  } quota_cfg_t;

  typedef struct packed {
    way_mask_t                    way_mask;
    weight_t                      weight;
    quota_cfg_t                   mshr_quota;
    quota_cfg_t                   rsp_quota;
    quota_cfg_t                   wb_quota;
    sketch_word_idx_t             sketch_base;
    logic [SketchLog2W-1:0]       sketch_log2_words;
    logic [AgingWindowW-1:0]      aging_window;
  } tenant_cfg_t;

  // ---------------------------------------------------------------------------
  // Slot and issue: ingress to keyhash, tagpipe, maint
  // ---------------------------------------------------------------------------

  // Request handle from issue on. epoch is the tenant's maintenance epoch
  // at acceptance.
  typedef struct packed {
    tenant_t tenant;
    key_t    key;
    tag_t    tag;
    opcode_e opcode;
    rid_t    rid;
    logic    epoch;
  } issue_t;

  // One slot, valid for exactly one cycle, at most once every SlotCycles.
  // A slot carries a request, a maintenance step or neither, and always
  // offers the pending retirement to tagpipe.
  typedef struct packed {
    logic   valid;
    logic   req_valid;
    logic   maint_valid;
    issue_t issue;
  } slot_t;

  // Resource take at issue (ingress to egress and mshr)
  typedef struct packed {
    logic    valid;
    tenant_t tenant;
    tag_t    tag;
    opcode_e opcode;
  } rsp_take_t;

  // Payload move into the response row at issue
  typedef struct packed {
    logic  valid;
    rid_t  rid;
    beat_t beat;
    data_t data;
  } beat_wr_t;

  // ---------------------------------------------------------------------------
  // keyhash
  // ---------------------------------------------------------------------------

  // Stage one result, one cycle after the slot, for the tag RAM read
  typedef struct packed {
    logic valid;
    set_t set;
  } set_sel_t;

  typedef enum logic [1:0] {
    KH_OK          = 2'd0,
    KH_DISABLED    = 2'd1,
    KH_WRONG_OWNER = 2'd2,
    KH_ROW_RANGE   = 2'd3
  } kh_check_e;

  // Stage two result, two cycles after the slot
  typedef struct packed {
    logic                          valid;
    slot_t                         slot;
    set_t                          set;
    addr_t                         addr;
    format_e                       format;
    kh_check_e                     check;
    logic [SketchRows-1:0][SketchIdxW-1:0] sketch_idx;
  } key_info_t;

  // Victim key hash port (tagpipe to keyhash to sketch)
  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    key_t     key;
  } victim_key_t;

  typedef struct packed {
    logic                                  valid;
    mshr_id_t                              mshr_id;
    tenant_t                               owner;
    logic [SketchRows-1:0][SketchIdxW-1:0] sketch_idx;
  } victim_idx_t;

  // ---------------------------------------------------------------------------
  // tagpipe decision
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    DEC_HIT     = 3'd0,
    DEC_MERGE   = 3'd1,
    DEC_POISON  = 3'd2,
    DEC_WB_HIT  = 3'd3,
    DEC_MISS    = 3'd4,
    DEC_DECERR  = 3'd5
  } decision_e;

  // Sketch admission request for a miss, at the decision
  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    tenant_t  tenant;
    logic     free_way;
    logic     has_victim;
  } admit_req_t;

  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    logic     admit;
  } admit_t;

  // ---------------------------------------------------------------------------
  // mshr
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MSHR_CMD_RELEASE = 2'd0,
    MSHR_CMD_ALLOC   = 2'd1,
    MSHR_CMD_MERGE   = 2'd2
  } mshr_cmd_e;

  // Key match at the slot, answered one cycle later
  typedef struct packed {
    logic     hit;
    mshr_id_t mshr_id;
  } mshr_match_t;

  // Command at the decision. ALLOC carries the first waiter. The write
  // dependency names the newest write of the key still awaiting B, if any.
  typedef struct packed {
    logic      valid;
    mshr_cmd_e cmd;
    mshr_id_t  mshr_id;
    tenant_t   tenant;
    key_t      key;
    addr_t     addr;
    format_e   format;
    set_t      set;
    logic      has_way;
    way_t      way;
    logic      victim_valid;
    key_t      victim_key;
    logic      from_wb;
    wb_id_t    wb_id;
    logic      wait_write;
    trk_id_t   wait_trk;
    rid_t      rid;
    opcode_e   opcode;
    logic      epoch;
  } mshr_cmd_t;

  // Retirement offered to tagpipe at every slot
  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    tenant_t  tenant;
    key_t     key;
    addr_t    addr;
    set_t     set;
    logic     has_way;
    way_t     way;
    logic     victim_valid;
    key_t     victim_key;
    logic     admit;
    logic     changed;
    logic     fill_error;
  } retire_t;

  // Outcome of a retirement, one per slot
  typedef enum logic [1:0] {
    RET_ALLOCATE = 2'd0,
    RET_DROP     = 2'd1,
    RET_WRITE    = 2'd2,
    RET_ERROR    = 2'd3
  } retire_e;

  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    retire_e  outcome;
    wb_id_t   wb_id;
  } retire_ack_t;

  // ---------------------------------------------------------------------------
  // dataarr
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    DA_LOOKUP   = 3'd0,
    DA_UPDATE   = 3'd1,
    DA_VICTIM   = 3'd2,
    DA_FILL     = 3'd3,
    DA_WB_ROW   = 3'd4
  } da_op_e;

  // One row operation on one bank. DA_LOOKUP reads to egress, DA_UPDATE
  // reads through gradacc and writes back in place, DA_VICTIM reads into a
  // write-back entry, DA_FILL writes the MSHR's buffer into the way once the
  // buffer is final.
  typedef struct packed {
    logic      valid;
    da_op_e    op;
    set_t      set;
    way_t      way;
    tenant_t   tenant;
    key_t      key;
    format_e   format;
    rid_t      rid;
    mshr_id_t  mshr_id;
    wb_id_t    wb_id;
    logic      epoch;
  } da_op_t;

  // Data beat with its row-level uncorrectable flag
  typedef struct packed {
    logic  valid;
    beat_t beat;
    data_t data;
    logic  poison;
  } row_beat_t;

  // Response data beat into egress
  typedef struct packed {
    logic  valid;
    rid_t  rid;
    beat_t beat;
    data_t data;
    logic  poison;
  } rsp_beat_t;

  // Response completion without data, or the last beat's status
  typedef struct packed {
    logic    valid;
    rid_t    rid;
    status_e status;
  } rsp_done_t;

  // Payload read from the response row (request, data one cycle later)
  typedef struct packed {
    logic  valid;
    rid_t  rid;
    beat_t beat;
  } pay_rd_t;

  // ---------------------------------------------------------------------------
  // gradacc
  // ---------------------------------------------------------------------------

  typedef enum logic {
    ACC_SRC_DATAARR = 1'b0,
    ACC_SRC_MSHR    = 1'b1
  } acc_src_e;

  // One beat in. With forward set, the row beat is taken from gradacc's own
  // result of the same beat four cycles earlier.
  typedef struct packed {
    logic     valid;
    acc_src_e src;
    format_e  format;
    logic     forward;
    beat_t    beat;
    data_t    row;
    data_t    grad;
    logic     poison;
    mshr_id_t mshr_id;
    rid_t     rid;
  } acc_in_t;

  typedef struct packed {
    logic     valid;
    acc_src_e src;
    beat_t    beat;
    data_t    data;
    logic     poison;
    mshr_id_t mshr_id;
    rid_t     rid;
  } acc_out_t;

  localparam int unsigned AccLatency = 3;

  // ---------------------------------------------------------------------------
  // wbuf and tracker
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WB_SRC_DATAARR = 2'd0,
    WB_SRC_MSHR    = 2'd1
  } wb_src_e;

  // Allocation by tagpipe, charged to tenant. wb_id is the entry offered on
  // the free port, which wbuf must take.
  typedef struct packed {
    logic     valid;
    wb_src_e  src;
    tenant_t  tenant;
    key_t     key;
    mshr_id_t mshr_id;
    wb_id_t   wb_id;
  } wb_alloc_t;

  // Key probe at the slot, answered one cycle later
  typedef struct packed {
    logic    wb_hit;
    wb_id_t  wb_id;
    logic    poisoned;
    logic    write_pending;
    trk_id_t write_trk;
  } wb_match_t;

  // Forwarded beat from an entry to an MSHR allocated from it
  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    beat_t    beat;
    data_t    data;
    logic     poison;
  } fwd_beat_t;

  // Write completion broadcast, at B or when a write is suppressed
  typedef struct packed {
    logic    valid;
    trk_id_t trk_id;
    logic    error;
  } write_done_t;

  // ---------------------------------------------------------------------------
  // axim
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    tenant_t  tenant;
    addr_t    addr;
  } fill_req_t;

  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    beat_t    beat;
    data_t    data;
    logic     error;
  } fill_beat_t;

  typedef struct packed {
    logic    valid;
    trk_id_t trk_id;
    tenant_t tenant;
    addr_t   addr;
  } write_req_t;

  typedef struct packed {
    logic    valid;
    trk_id_t trk_id;
    beat_t   beat;
    data_t   data;
  } write_beat_t;

  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  localparam logic [7:0] AxiLen = 8'd3;
  localparam logic [2:0] AxiSize = 3'd6;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b000;

  // ---------------------------------------------------------------------------
  // maint
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MAINT_NONE       = 2'd0,
    MAINT_FLUSH      = 2'd1,
    MAINT_INVALIDATE = 2'd2
  } maint_op_e;

  typedef enum logic [1:0] {
    SCOPE_TABLE  = 2'd0,
    SCOPE_TENANT = 2'd1,
    SCOPE_ALL    = 2'd2
  } maint_scope_e;

  typedef struct packed {
    logic         valid;
    maint_op_e    op;
    maint_scope_e scope;
    table_t       table_id;
    tenant_t      tenant;
  } maint_cmd_t;

  // Walk step placed in a slot
  typedef struct packed {
    maint_op_e    op;
    maint_scope_e scope;
    table_t       table_id;
    tenant_t      tenant;
    set_t         set;
  } maint_step_t;

  // Step outcome, at the decision of the maintenance slot
  typedef struct packed {
    logic valid;
    logic revisit;
  } maint_step_ack_t;

  // Requests taking effect, per tenant and epoch
  typedef struct packed {
    logic                valid;
    tenant_t             tenant;
    logic                epoch;
    logic [RidW:0]       count;
  } effect_t;

  // ---------------------------------------------------------------------------
  // Counters and errors to csr
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    CTR_HIT     = 3'd0,
    CTR_MISS    = 3'd1,
    CTR_ADMIT   = 3'd2,
    CTR_REJECT  = 3'd3,
    CTR_WB_ROW  = 3'd4,
    CTR_STALL   = 3'd5,
    CTR_DECERR  = 3'd6
  } counter_e;

  localparam int unsigned NumCounters = 7;

  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_ECC_UNCORR    = 4'd1,
    ERR_FILL          = 4'd2,
    ERR_WRITE         = 4'd3,
    ERR_WRITE_SUPPR   = 4'd4,
    ERR_NO_CREDIT     = 4'd5,
    ERR_NO_PAY_CREDIT = 4'd6,
    ERR_POISON_FULL   = 4'd7
  } err_code_e;

  typedef struct packed {
    logic      valid;
    err_code_e code;
    tenant_t   tenant;
    key_t      key;
  } err_evt_t;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets on APB)
  // ---------------------------------------------------------------------------

  localparam int unsigned ApbAddrW = 12;

  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegMaintCmd = 12'h010;
  localparam logic [ApbAddrW-1:0] RegMaintStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegMaintDone = 12'h018;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrKey = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrClear = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegPoisonClear = 12'h030;
  localparam logic [ApbAddrW-1:0] RegEccCorrected = 12'h034;

  localparam logic [ApbAddrW-1:0] RegTenantBase = 12'h100;
  localparam int unsigned TenantStride = 32;
  localparam logic [ApbAddrW-1:0] RegTenantWayMask = 12'h00;
  localparam logic [ApbAddrW-1:0] RegTenantWeight = 12'h04;
  localparam logic [ApbAddrW-1:0] RegTenantMshrQuota = 12'h08;
  localparam logic [ApbAddrW-1:0] RegTenantRspQuota = 12'h0C;
  localparam logic [ApbAddrW-1:0] RegTenantWbQuota = 12'h10;
  localparam logic [ApbAddrW-1:0] RegTenantSketch = 12'h14;
  localparam logic [ApbAddrW-1:0] RegTenantAging = 12'h18;

  localparam logic [ApbAddrW-1:0] RegCounterBase = 12'h200;
  localparam int unsigned CounterStride = 32;

  localparam logic [ApbAddrW-1:0] RegTableBase = 12'h400;
  localparam int unsigned TableStride = 16;
  localparam logic [ApbAddrW-1:0] RegTableCtrl = 12'h0;
  localparam logic [ApbAddrW-1:0] RegTableBaseLo = 12'h4;
  localparam logic [ApbAddrW-1:0] RegTableBaseHi = 12'h8;
  localparam logic [ApbAddrW-1:0] RegTableRows = 12'hC;

  localparam logic [31:0] BlockIdValue = 32'h425A_4552;

  // ---------------------------------------------------------------------------
  // H3 matrices
  // ---------------------------------------------------------------------------

`include "bzt_h3.svh"

  // H3 hash of a key under one matrix
  function automatic logic [SketchIdxW-1:0] h3_sketch(
      input key_t key, input logic [KeyW-1:0][SketchIdxW-1:0] matrix);
    logic [SketchIdxW-1:0] hash;
    hash = '0;
    for (int bit_index = 0; bit_index < KeyW; bit_index++) begin
      if (key[bit_index]) hash ^= matrix[bit_index];
    end
    return hash;
  endfunction

  function automatic set_t h3_set(input key_t key);
    set_t hash;
    hash = '0;
    for (int bit_index = 0; bit_index < KeyW; bit_index++) begin
      if (key[bit_index]) hash ^= H3_SET[bit_index];
    end
    return hash;
  endfunction

  // ---------------------------------------------------------------------------
  // csr
  // ---------------------------------------------------------------------------

  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = ApbDataW / 8;

  // Maintenance places: one per tenant, then one for scope all
  localparam int unsigned MaintPlaces = MaxTenants + 1;
  localparam int unsigned MaintPlaceAll = MaxTenants;

  // Corrected words reported in one cycle, 0 to 32
  localparam int unsigned EccCountW = 6;

  // Poison clear of one place, a tenant for a table clear or all
  typedef struct packed {
    logic    valid;
    logic    all;
    tenant_t tenant;
    table_t  table_id;
  } poison_clear_t;

  // ---------------------------------------------------------------------------
  // tagpipe
  // ---------------------------------------------------------------------------

  // An MSHR is allocated from a write-back entry, which forwards its row to it
  typedef struct packed {
    logic     valid;
    wb_id_t   wb_id;
    mshr_id_t mshr_id;
  } wb_forward_t;

  // Retirement decided at the slot and carried to its outputs
  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    tenant_t  tenant;
    key_t     key;
    key_t     victim_key;
    set_t     set;
    way_t     way;
    retire_e  outcome;
    logic     victim_valid;
    logic     victim_wb;
    logic     wb_take;
    wb_id_t   wb_id;
  } tagpipe_ret_t;

  // ---------------------------------------------------------------------------
  // ingress
  // ---------------------------------------------------------------------------

  // MSHR reservation at issue (ingress to mshr)
  typedef struct packed {
    logic    valid;
    tenant_t tenant;
  } mshr_reserve_t;

  // ---------------------------------------------------------------------------
  // axim
  // ---------------------------------------------------------------------------

  // Tracker id whose W beats axim takes next, and the one after it, in AW
  // order (axim to wbuf)
  typedef struct packed {
    logic    valid;
    trk_id_t trk_id;
    logic    after_valid;
    trk_id_t after_trk_id;
  } write_next_t;

  // ---------------------------------------------------------------------------
  // sketch
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                                    epoch;
    logic [SketchCountersPerWord-1:0][SketchCounterW-1:0] count;
  } sketch_word_t;

  // ---------------------------------------------------------------------------
  // dataarr
  // ---------------------------------------------------------------------------

  // Row beat into a write-back entry. poison on the last beat covers the row.
  typedef struct packed {
    logic   valid;
    wb_id_t wb_id;
    beat_t  beat;
    data_t  data;
    logic   poison;
  } wb_beat_t;

  // Shared port a bank operation streams through
  typedef enum logic [1:0] {
    DA_PORT_EGRESS = 2'd0,
    DA_PORT_WBUF   = 2'd1,
    DA_PORT_FILL   = 2'd2
  } da_port_e;

  // One bank RAM access in the schedule
  typedef enum logic [1:0] {
    DA_CMD_READ_EGRESS = 2'd0,
    DA_CMD_READ_WBUF   = 2'd1,
    DA_CMD_WRITE_FILL  = 2'd2,
    DA_CMD_WRITE_UPD   = 2'd3
  } da_cmd_e;

  // Hsiao check bits for data_bits: the fewest whose odd columns of weight
  // three or more are enough for every data bit
  function automatic int unsigned secded_check_bits(int unsigned data_bits);
    int unsigned bits;
    bits = 3;
    while (((1 << (bits - 1)) - bits) < data_bits) begin
      bits++;
    end
    return bits;
  endfunction

  // Hsiao check matrix as the column of each data bit: the columns of weight
  // three in increasing order, then the rotations of five ones. Check bit r
  // covers the data bits whose column has bit r set. Columns sit in the low
  // check_bits of each entry, for at most WordW data and EccW check bits.
  function automatic logic [WordW-1:0][EccW-1:0] secded_columns(int unsigned data_bits,
                                                                int unsigned check_bits);
    logic [WordW-1:0][EccW-1:0] columns;
    logic [EccW-1:0] mask;
    int unsigned next;
    columns = '0;
    mask = EccW'((1 << check_bits) - 1);
    next = 0;
    for (int unsigned value = 0; value < (1 << check_bits); value++) begin
      if (($countones(EccW'(value)) == 3) && (next < data_bits)) begin
        columns[next] = EccW'(value);
        next++;
      end
    end
    for (int unsigned shift = 0; shift < check_bits; shift++) begin
      if (next < data_bits) begin
        columns[next] = EccW'(((32'h1F << shift) | (32'h1F >> (check_bits - shift))) & 32'(mask));
        next++;
      end
    end
    return columns;
  endfunction

  // The data array's (72,64) code
  localparam logic [WordW-1:0][EccW-1:0] SecdedColumns = secded_columns(WordW, EccW);

  // ---------------------------------------------------------------------------
  // mshr
  // ---------------------------------------------------------------------------

  // Fill buffer read by dataarr, data one cycle later
  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
    beat_t    beat;
  } fill_rd_t;

  // Fill buffer beat pushed into a write-back entry
  typedef struct packed {
    logic   valid;
    wb_id_t wb_id;
    beat_t  beat;
    data_t  data;
  } wb_copy_t;

  // Cycles from an allocation within which its admission result arrives
  localparam int unsigned AdmitWindow = 12;

  // ---------------------------------------------------------------------------
  // wbuf
  // ---------------------------------------------------------------------------

  // Poison store check of a held AR's key (mshr to wbuf), answered one cycle
  // later
  typedef struct packed {
    logic valid;
    key_t key;
  } poison_probe_t;

  // Error events of wbuf in one cycle: the write's own, then POISON_FULL
  localparam int unsigned WbErrSources = 2;

endpackage

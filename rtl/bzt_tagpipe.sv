// Tag pipeline

module bzt_tagpipe
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = MaxTenants,
    parameter int unsigned NumSets = MaxSets,
    parameter int unsigned NumWays = bzt_pkg::NumWays,
    parameter bit Training = 1'b1,
    localparam int unsigned SetIdxW = (NumSets > 1) ? $clog2(NumSets) : 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  slot_t                            slot_i,
    input  retire_t                          retire_i,
    input  maint_step_t                      maint_step_i,
    input  set_sel_t                         set_i,
    input  mshr_match_t                      mshr_match_i,
    input  wb_match_t                        wb_match_i,
    input  key_info_t                        key_info_i,
    input  descriptor_t     [ NumTables-1:0] desc_i,
    input  tenant_cfg_t     [NumTenants-1:0] tenant_cfg_i,
    input  logic            [NumTenants-1:0] wb_free_i,
    input  wb_id_t                           wb_free_id_i,
    input  mshr_id_t                         mshr_free_id_i,
    output retire_ack_t                      retire_ack_o,
    output mshr_cmd_t                        mshr_cmd_o,
    output da_op_t                           da_req_o,
    output da_op_t          [           1:0] da_ret_o,
    output da_op_t                           da_maint_o,
    output wb_alloc_t                        wb_alloc_o,
    output wb_forward_t                      wb_forward_o,
    output admit_req_t                       admit_req_o,
    output victim_key_t                      victim_key_o,
    output rsp_done_t                        done_o,
    output maint_step_ack_t                  maint_ack_o,
    output effect_t                          effect_o,
    output logic            [NumTenants-1:0] ctr_hit_o,
    output logic            [NumTenants-1:0] ctr_miss_o,
    output logic            [NumTenants-1:0] ctr_decerr_o
);

  `include "bzt_assert.svh"

  localparam int unsigned TagWordW = NumWays * KeyW;
  localparam rrpv_t RrpvInsert = 2'd2;
  localparam rrpv_t RrpvHit = 2'd0;
  localparam int unsigned GapW = $clog2(SlotCycles + 1);

  // Select a tenant's bit without indexing past NumTenants
  function automatic logic tenant_bit(logic [NumTenants-1:0] bits, tenant_t tenant);
    logic result;
    result = 1'b0;
    for (int index = 0; index < NumTenants; index++) begin
      if (tenant == tenant_t'(index)) result = bits[index];
    end
    return result;
  endfunction

  function automatic way_t way_index(way_mask_t onehot);
    way_t result;
    result = '0;
    for (int way = 0; way < NumWays; way++) begin
      if (onehot[way]) result |= way_t'(way);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Way state
  // ---------------------------------------------------------------------------

  way_mask_t [NumSets-1:0]              valid_q;
  way_mask_t [NumSets-1:0]              dirty_q;
  way_mask_t [NumSets-1:0]              reserved_q;
  rrpv_t     [NumSets-1:0][NumWays-1:0] rrpv_q;

  logic                                 way_wr_q;
  logic      [SetIdxW-1:0]              way_wr_set_q;
  way_mask_t valid_wr_d, valid_wr_q;
  way_mask_t dirty_wr_d, dirty_wr_q;
  way_mask_t reserved_wr_d, reserved_wr_q;
  rrpv_t [NumWays-1:0] rrpv_wr_d, rrpv_wr_q;

  // ---------------------------------------------------------------------------
  // Cycle S: the retirement takes effect
  // ---------------------------------------------------------------------------

  logic               ret_take;
  logic [SetIdxW-1:0] ret_set;
  logic               ret_victim_valid;
  logic               ret_victim_dirty;
  logic               ret_install;
  logic               ret_victim_wb;
  logic               ret_wb_ok;
  logic               ret_allocate;
  tagpipe_ret_t ret_d, ret_s1_q, ret_s2_q, ret_s3_q;

  assign ret_take = slot_i.valid && retire_i.valid;
  assign ret_set = retire_i.set[SetIdxW-1:0];
  assign ret_victim_valid = valid_q[ret_set][retire_i.way];
  assign ret_victim_dirty = dirty_q[ret_set][retire_i.way];
  assign ret_wb_ok = tenant_bit(wb_free_i, retire_i.tenant);

  // A reserved way still invalid is filled whatever the sketch decided
  assign ret_install   = retire_i.has_way && !retire_i.fill_error &&
                         (retire_i.admit || !ret_victim_valid);
  assign ret_victim_wb = ret_install && ret_victim_valid && ret_victim_dirty;

  always_comb begin
    ret_d              = '0;
    ret_d.valid        = ret_take;
    ret_d.mshr_id      = retire_i.mshr_id;
    ret_d.tenant       = retire_i.tenant;
    ret_d.key          = retire_i.key;
    ret_d.victim_key   = retire_i.victim_key;
    ret_d.set          = retire_i.set;
    ret_d.way          = retire_i.way;
    ret_d.victim_valid = ret_victim_valid;
    ret_d.wb_id        = wb_free_id_i;
    ret_d.outcome      = RET_DROP;
    if (retire_i.fill_error) begin
      ret_d.outcome = RET_ERROR;
    end else if (ret_install && !(ret_victim_wb && !ret_wb_ok)) begin
      ret_d.outcome   = RET_ALLOCATE;
      ret_d.victim_wb = ret_victim_wb;
      ret_d.wb_take   = ret_victim_wb;
    end else if (!ret_install && Training && retire_i.changed) begin
      ret_d.outcome = RET_WRITE;
      ret_d.wb_take = 1'b1;
    end
  end

  assign ret_allocate = ret_take && (ret_d.outcome == RET_ALLOCATE);

  // ---------------------------------------------------------------------------
  // Way state registers
  // ---------------------------------------------------------------------------

  // Write the retirement at S and the slot's decision at S+3. Slots are at
  // least four cycles apart, so the two never meet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      reserved_q <= '0;
      rrpv_q     <= '0;
    end else begin
      if (ret_take && retire_i.has_way) begin
        reserved_q[ret_set][retire_i.way] <= 1'b0;
      end
      if (ret_allocate) begin
        valid_q[ret_set][retire_i.way] <= 1'b1;
        rrpv_q[ret_set][retire_i.way]  <= RrpvInsert;
      end
      if (way_wr_q) begin
        valid_q[way_wr_set_q]    <= valid_wr_q;
        reserved_q[way_wr_set_q] <= reserved_wr_q;
        rrpv_q[way_wr_set_q]     <= rrpv_wr_q;
      end
    end
  end

  if (Training) begin : g_dirty
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dirty_q <= '0;
      end else begin
        if (ret_allocate) begin
          dirty_q[ret_set][retire_i.way] <= retire_i.changed;
        end
        if (way_wr_q) begin
          dirty_q[way_wr_set_q] <= dirty_wr_q;
        end
      end
    end
  end else begin : g_no_dirty
    logic unused_dirty;
    assign dirty_q      = '0;
    assign unused_dirty = ^{dirty_wr_q, retire_i.changed};
  end

  // ---------------------------------------------------------------------------
  // Cycle S+1: tag read
  // ---------------------------------------------------------------------------

  slot_t slot_s1_q, slot_s2_q;
  maint_step_t step_s1_q, step_s2_q;
  logic                      read_en;
  logic        [SetIdxW-1:0] read_set;
  set_t                      set_s2_q;
  way_mask_t                 valid_s2_q;
  way_mask_t                 dirty_s2_q;
  way_mask_t                 reserved_s2_q;
  rrpv_t       [NumWays-1:0] rrpv_s2_q;
  mshr_match_t               mshr_match_s2_q;
  wb_match_t                 wb_match_s2_q;
  logic                      patch_s2_q;
  logic                      bypass_s2_q;
  key_t                      ret_s1_wb_key;

  assign read_en = slot_s1_q.valid && (slot_s1_q.req_valid || slot_s1_q.maint_valid);
  assign read_set = slot_s1_q.maint_valid ? step_s1_q.set[SetIdxW-1:0] : set_i.set[SetIdxW-1:0];

  assign ret_s1_wb_key = ret_s1_q.victim_wb ? ret_s1_q.victim_key : ret_s1_q.key;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_s1_q <= '0;
      step_s1_q <= '0;
      ret_s1_q  <= '0;
    end else begin
      slot_s1_q <= slot_i;
      ret_s1_q  <= ret_d;
      if (slot_i.valid) begin
        step_s1_q <= maint_step_i;
      end
    end
  end

  // Capture the set's way state, the probes, and how the slot's own
  // retirement changes what the request reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_s2_q       <= '0;
      step_s2_q       <= '0;
      ret_s2_q        <= '0;
      set_s2_q        <= '0;
      valid_s2_q      <= '0;
      reserved_s2_q   <= '0;
      rrpv_s2_q       <= '0;
      mshr_match_s2_q <= '0;
      patch_s2_q      <= 1'b0;
    end else begin
      slot_s2_q <= slot_s1_q;
      step_s2_q <= step_s1_q;
      ret_s2_q  <= ret_s1_q;
      if (read_en) begin
        set_s2_q <= set_t'(read_set);
        valid_s2_q <= valid_q[read_set];
        reserved_s2_q <= reserved_q[read_set];
        rrpv_s2_q <= rrpv_q[read_set];
        mshr_match_s2_q <= mshr_match_i;
        patch_s2_q      <= ret_s1_q.valid && (ret_s1_q.outcome == RET_ALLOCATE) &&
                           (ret_s1_q.set[SetIdxW-1:0] == read_set);
      end
    end
  end

  // Capture dirty state and write-back probes only where rows are written back
  if (Training) begin : g_dirty_read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dirty_s2_q    <= '0;
        wb_match_s2_q <= '0;
        bypass_s2_q   <= 1'b0;
      end else if (read_en) begin
        dirty_s2_q <= dirty_q[read_set];
        wb_match_s2_q <= wb_match_i;
        bypass_s2_q <= ret_s1_q.valid && ret_s1_q.wb_take && (ret_s1_wb_key == slot_s1_q.issue.key);
      end
    end
  end else begin : g_no_dirty_read
    logic unused_write_side;

    assign dirty_s2_q        = '0;
    assign wb_match_s2_q     = '0;
    assign bypass_s2_q       = 1'b0;
    assign unused_write_side = ^{wb_match_i, ret_s1_wb_key};
  end

  // ---------------------------------------------------------------------------
  // Tag key RAM
  // ---------------------------------------------------------------------------

  // The RAM has no write mask, so the retirement's key write reads its set
  // at S+2 and writes it back at S+3. The request of the same slot read the
  // set at S+1 and sees the new key through patch_s2_q.
  logic               ram_req;
  logic               ram_we;
  logic [SetIdxW-1:0] ram_addr;
  key_t [NumWays-1:0] ram_wdata;
  key_t [NumWays-1:0] ram_rdata;
  logic               ret_read;
  logic               ret_write;

  assign ret_read  = ret_s2_q.valid && (ret_s2_q.outcome == RET_ALLOCATE);
  assign ret_write = ret_s3_q.valid && (ret_s3_q.outcome == RET_ALLOCATE);

  always_comb begin
    ram_req  = read_en || ret_read || ret_write;
    ram_we   = ret_write;
    ram_addr = read_set;
    if (ret_write) begin
      ram_addr = ret_s3_q.set[SetIdxW-1:0];
    end else if (ret_read) begin
      ram_addr = ret_s2_q.set[SetIdxW-1:0];
    end
  end

  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      ram_wdata[way] = (ret_s3_q.way == way_t'(way)) ? ret_s3_q.key : ram_rdata[way];
    end
  end

  bzt_ram_sp #(
      .Depth(NumSets),
      .Width(TagWordW)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Cycle S+2: compare and decide
  // ---------------------------------------------------------------------------

  logic                    req_s2;
  logic                    maint_s2;
  issue_t                  issue;
  key_t      [NumWays-1:0] keys;
  way_mask_t               hit_vec;
  way_t                    hit_way;
  logic                    tag_hit;
  logic                    wb_hit;
  wb_id_t                  wb_hit_id;
  logic                    ret_took_wb;
  decision_e               decision;
  way_mask_t               req_mask;
  logic                    victim_has_way;
  logic                    victim_free_way;
  way_t                    victim_way;
  rrpv_t     [NumWays-1:0] victim_rrpv;
  logic                    victim_valid;
  key_t                    victim_key;
  logic                    is_alloc;
  logic                    is_update;

  assign req_s2   = slot_s2_q.valid && slot_s2_q.req_valid;
  assign maint_s2 = slot_s2_q.valid && slot_s2_q.maint_valid;
  assign issue    = slot_s2_q.issue;

  // Put the slot's retired key into the word read before it was written
  always_comb begin
    for (int way = 0; way < NumWays; way++) begin
      keys[way] = (patch_s2_q && (ret_s2_q.way == way_t'(way))) ? ret_s2_q.key : ram_rdata[way];
    end
  end

  // Compare all ways, reserved and outside the mask included
  always_comb begin
    hit_vec = '0;
    for (int way = 0; way < NumWays; way++) begin
      hit_vec[way] = valid_s2_q[way] && (keys[way] == issue.key);
    end
  end

  assign tag_hit     = hit_vec != '0;
  assign hit_way     = way_index(hit_vec);

  // The slot's retirement placed the key in a write-back entry that wbuf
  // could not yet show
  assign ret_took_wb = ret_s2_q.valid && ret_s2_q.wb_take;
  assign wb_hit      = bypass_s2_q || wb_match_s2_q.wb_hit;
  assign wb_hit_id   = bypass_s2_q ? ret_s2_q.wb_id : wb_match_s2_q.wb_id;

  always_comb begin
    if (key_info_i.check != KH_OK) begin
      decision = DEC_DECERR;
    end else if (mshr_match_s2_q.hit) begin
      decision = DEC_MERGE;
    end else if (wb_match_s2_q.poisoned) begin
      decision = DEC_POISON;
    end else if (tag_hit) begin
      decision = DEC_HIT;
    end else if (wb_hit) begin
      decision = DEC_WB_HIT;
    end else begin
      decision = DEC_MISS;
    end
  end

  assign is_alloc  = req_s2 && ((decision == DEC_WB_HIT) || (decision == DEC_MISS));
  assign is_update = Training && (issue.opcode == OP_UPDATE);

  // Choose the victim among the tenant's ways
  always_comb begin
    req_mask = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      if (issue.tenant == tenant_t'(tenant)) req_mask = tenant_cfg_i[tenant].way_mask;
    end
  end

  bzt_tagpipe_victim #(
      .NumWays(NumWays)
  ) u_victim (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mask_i    (req_mask),
      .valid_i   (valid_s2_q),
      .reserved_i(reserved_s2_q),
      .rrpv_i    (rrpv_s2_q),
      .has_way_o (victim_has_way),
      .free_way_o(victim_free_way),
      .way_o     (victim_way),
      .rrpv_o    (victim_rrpv)
  );

  assign victim_valid = victim_has_way && valid_s2_q[victim_way];
  assign victim_key   = victim_valid ? keys[victim_way] : '0;

  // ---------------------------------------------------------------------------
  // Cycle S+2: maintenance step
  // ---------------------------------------------------------------------------

  tenant_t   [NumWays-1:0] owners;
  way_mask_t               in_scope;
  way_mask_t               dirty_scope;
  way_mask_t               flush_pick;
  way_mask_t               flushed;
  way_t                    flush_way;
  tenant_t                 flush_owner;
  logic                    maint_take;

  always_comb begin
    in_scope = '0;
    for (int way = 0; way < NumWays; way++) begin
      owners[way] = desc_i[keys[way].table_id].owner;
      unique case (step_s2_q.scope)
        SCOPE_TABLE:  in_scope[way] = keys[way].table_id == step_s2_q.table_id;
        SCOPE_TENANT: in_scope[way] = owners[way] == step_s2_q.tenant;
        SCOPE_ALL:    in_scope[way] = 1'b1;
        default:      in_scope[way] = 1'b0;
      endcase
      in_scope[way] = in_scope[way] && valid_s2_q[way] && (step_s2_q.op != MAINT_NONE);
    end
  end

  // Write back the lowest dirty way in scope when an entry is left
  assign dirty_scope = in_scope & dirty_s2_q;
  assign flush_pick = dirty_scope & (~dirty_scope + 1'b1);
  assign flush_way = way_index(flush_pick);
  assign flush_owner = owners[flush_way];
  assign maint_take = maint_s2 && (dirty_scope != '0) && !ret_took_wb && tenant_bit(
      wb_free_i, flush_owner
  );
  assign flushed = maint_take ? flush_pick : '0;

  // ---------------------------------------------------------------------------
  // Cycle S+2: new way state of the set
  // ---------------------------------------------------------------------------

  always_comb begin
    valid_wr_d    = valid_s2_q;
    dirty_wr_d    = dirty_s2_q;
    reserved_wr_d = reserved_s2_q;
    rrpv_wr_d     = rrpv_s2_q;

    // Promote a hit and mark an update dirty
    if (req_s2 && (decision == DEC_HIT)) begin
      rrpv_wr_d[hit_way] = RrpvHit;
      if (is_update) dirty_wr_d[hit_way] = 1'b1;
    end

    // Age the candidates and reserve the victim
    if (is_alloc) begin
      rrpv_wr_d = victim_rrpv;
      if (victim_has_way) reserved_wr_d[victim_way] = 1'b1;
    end

    // Clean the written-back way, and drop ways on invalidate
    if (maint_s2) begin
      dirty_wr_d = dirty_s2_q & ~flushed;
      if (step_s2_q.op == MAINT_INVALIDATE) begin
        valid_wr_d = valid_s2_q & ~(flushed | (in_scope & ~dirty_s2_q));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_wr_q      <= 1'b0;
      way_wr_set_q  <= '0;
      valid_wr_q    <= '0;
      reserved_wr_q <= '0;
      rrpv_wr_q     <= '0;
    end else begin
      way_wr_q <= req_s2 || maint_s2;
      if (req_s2 || maint_s2) begin
        way_wr_set_q  <= set_s2_q[SetIdxW-1:0];
        valid_wr_q    <= valid_wr_d;
        reserved_wr_q <= reserved_wr_d;
        rrpv_wr_q     <= rrpv_wr_d;
      end
    end
  end

  if (Training) begin : g_dirty_write
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dirty_wr_q <= '0;
      end else if (req_s2 || maint_s2) begin
        dirty_wr_q <= dirty_wr_d;
      end
    end
  end else begin : g_no_dirty_write
    logic unused_dirty_write;

    assign dirty_wr_q         = '0;
    assign unused_dirty_write = ^dirty_wr_d;
  end

  // ---------------------------------------------------------------------------
  // Cycle S+2: outputs, registered for S+3
  // ---------------------------------------------------------------------------

  retire_ack_t                      retire_ack_d;
  mshr_cmd_t                        mshr_cmd_d;
  da_op_t                           da_req_d;
  da_op_t          [           1:0] da_ret_d;
  da_op_t                           da_maint_d;
  wb_alloc_t                        wb_alloc_d;
  wb_forward_t                      wb_forward_d;
  admit_req_t                       admit_req_d;
  victim_key_t                      victim_key_d;
  rsp_done_t                        done_d;
  maint_step_ack_t                  maint_ack_d;
  effect_t                          effect_d;
  logic            [NumTenants-1:0] ctr_hit_d;
  logic            [NumTenants-1:0] ctr_miss_d;
  logic            [NumTenants-1:0] ctr_decerr_d;

  // Retirement: victim read ahead of the fill, and the entry it takes
  always_comb begin
    retire_ack_d         = '0;
    retire_ack_d.valid   = ret_s2_q.valid;
    retire_ack_d.mshr_id = ret_s2_q.mshr_id;
    retire_ack_d.outcome = ret_s2_q.outcome;
    retire_ack_d.wb_id   = ret_s2_q.wb_take ? ret_s2_q.wb_id : '0;

    da_ret_d             = '0;
    if (ret_read) begin
      da_ret_d[0].valid   = ret_s2_q.victim_wb;
      da_ret_d[0].op      = DA_VICTIM;
      da_ret_d[0].set     = ret_s2_q.set;
      da_ret_d[0].way     = ret_s2_q.way;
      da_ret_d[0].tenant  = ret_s2_q.tenant;
      da_ret_d[0].key     = ret_s2_q.victim_key;
      da_ret_d[0].mshr_id = ret_s2_q.mshr_id;
      da_ret_d[0].wb_id   = ret_s2_q.wb_id;
      da_ret_d[1].valid   = 1'b1;
      da_ret_d[1].op      = DA_FILL;
      da_ret_d[1].set     = ret_s2_q.set;
      da_ret_d[1].way     = ret_s2_q.way;
      da_ret_d[1].tenant  = ret_s2_q.tenant;
      da_ret_d[1].key     = ret_s2_q.key;
      da_ret_d[1].mshr_id = ret_s2_q.mshr_id;
    end
  end

  // One write-back entry per slot, the retirement's first
  always_comb begin
    wb_alloc_d = '0;
    if (ret_took_wb) begin
      wb_alloc_d.valid   = 1'b1;
      wb_alloc_d.src     = ret_s2_q.victim_wb ? WB_SRC_DATAARR : WB_SRC_MSHR;
      wb_alloc_d.tenant  = ret_s2_q.tenant;
      wb_alloc_d.key     = ret_s2_q.victim_wb ? ret_s2_q.victim_key : ret_s2_q.key;
      wb_alloc_d.mshr_id = ret_s2_q.mshr_id;
      wb_alloc_d.wb_id   = ret_s2_q.wb_id;
    end else if (maint_take) begin
      wb_alloc_d.valid  = 1'b1;
      wb_alloc_d.src    = WB_SRC_DATAARR;
      wb_alloc_d.tenant = flush_owner;
      wb_alloc_d.key    = keys[flush_way];
      wb_alloc_d.wb_id  = wb_free_id_i;
    end
  end

  // Walk step: its write-back read and whether the set needs another visit
  always_comb begin
    da_maint_d = '0;
    if (maint_take) begin
      da_maint_d.valid  = 1'b1;
      da_maint_d.op     = DA_VICTIM;
      da_maint_d.set    = step_s2_q.set;
      da_maint_d.way    = flush_way;
      da_maint_d.tenant = flush_owner;
      da_maint_d.key    = keys[flush_way];
      da_maint_d.wb_id  = wb_free_id_i;
    end
    maint_ack_d.valid   = maint_s2;
    maint_ack_d.revisit = maint_s2 && ((dirty_scope & ~flushed) != '0);
  end

  // Request: MSHR command, data operation, completions
  always_comb begin
    mshr_cmd_d     = '0;
    da_req_d       = '0;
    wb_forward_d = '0;
    admit_req_d    = '0;
    victim_key_d   = '0;
    done_d         = '0;
    effect_d       = '0;
    ctr_hit_d      = '0;
    ctr_miss_d     = '0;
    ctr_decerr_d   = '0;

    if (req_s2) begin
      mshr_cmd_d.valid  = 1'b1;
      mshr_cmd_d.cmd    = MSHR_CMD_RELEASE;
      mshr_cmd_d.tenant = issue.tenant;
      mshr_cmd_d.key    = issue.key;
      mshr_cmd_d.addr   = key_info_i.addr;
      mshr_cmd_d.format = key_info_i.format;
      mshr_cmd_d.set    = set_s2_q;
      mshr_cmd_d.rid    = issue.rid;
      mshr_cmd_d.opcode = issue.opcode;
      mshr_cmd_d.epoch  = issue.epoch;

      for (int tenant = 0; tenant < NumTenants; tenant++) begin
        if (issue.tenant == tenant_t'(tenant)) begin
          ctr_hit_d[tenant]    = decision == DEC_HIT;
          ctr_miss_d[tenant]   = is_alloc;
          ctr_decerr_d[tenant] = decision == DEC_DECERR;
        end
      end

      unique case (decision)
        DEC_DECERR, DEC_POISON: begin
          done_d.valid    = 1'b1;
          done_d.rid      = issue.rid;
          done_d.status   = (decision == DEC_DECERR) ? ST_DECERR : ST_POISON;
          effect_d.valid  = 1'b1;
          effect_d.tenant = issue.tenant;
          effect_d.epoch  = issue.epoch;
          effect_d.count  = 1;
        end
        DEC_MERGE: begin
          mshr_cmd_d.cmd     = MSHR_CMD_MERGE;
          mshr_cmd_d.mshr_id = mshr_match_s2_q.mshr_id;
        end
        DEC_HIT: begin
          da_req_d.valid  = 1'b1;
          da_req_d.op     = is_update ? DA_UPDATE : DA_LOOKUP;
          da_req_d.set    = set_s2_q;
          da_req_d.way    = hit_way;
          da_req_d.tenant = issue.tenant;
          da_req_d.key    = issue.key;
          da_req_d.format = key_info_i.format;
          da_req_d.rid    = issue.rid;
          da_req_d.epoch  = issue.epoch;
        end
        DEC_WB_HIT, DEC_MISS: begin
          mshr_cmd_d.cmd          = MSHR_CMD_ALLOC;
          mshr_cmd_d.mshr_id      = mshr_free_id_i;
          mshr_cmd_d.has_way      = victim_has_way;
          mshr_cmd_d.way          = victim_way;
          mshr_cmd_d.victim_valid = victim_valid;
          mshr_cmd_d.victim_key   = victim_key;
          mshr_cmd_d.from_wb      = decision == DEC_WB_HIT;
          mshr_cmd_d.wb_id        = (decision == DEC_WB_HIT) ? wb_hit_id : '0;
          mshr_cmd_d.wait_write   = wb_match_s2_q.write_pending;
          mshr_cmd_d.wait_trk     = wb_match_s2_q.write_trk;

          wb_forward_d.valid      = decision == DEC_WB_HIT;
          wb_forward_d.wb_id      = wb_hit_id;
          wb_forward_d.mshr_id    = mshr_free_id_i;

          admit_req_d.valid       = 1'b1;
          admit_req_d.mshr_id     = mshr_free_id_i;
          admit_req_d.tenant      = issue.tenant;
          admit_req_d.free_way    = victim_free_way;
          admit_req_d.has_victim  = victim_valid;

          victim_key_d.valid      = victim_valid;
          victim_key_d.mshr_id    = mshr_free_id_i;
          victim_key_d.key        = victim_key;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_s3_q       <= '0;
      retire_ack_o   <= '0;
      mshr_cmd_o     <= '0;
      da_req_o       <= '0;
      admit_req_o    <= '0;
      victim_key_o   <= '0;
      done_o         <= '0;
      maint_ack_o    <= '0;
      effect_o       <= '0;
      ctr_hit_o      <= '0;
      ctr_miss_o     <= '0;
      ctr_decerr_o   <= '0;
    end else begin
      ret_s3_q       <= ret_s2_q;
      retire_ack_o   <= retire_ack_d;
      mshr_cmd_o     <= mshr_cmd_d;
      da_req_o       <= da_req_d;
      admit_req_o    <= admit_req_d;
      victim_key_o   <= victim_key_d;
      done_o         <= done_d;
      maint_ack_o    <= maint_ack_d;
      effect_o       <= effect_d;
      ctr_hit_o      <= ctr_hit_d;
      ctr_miss_o     <= ctr_miss_d;
      ctr_decerr_o   <= ctr_decerr_d;
    end
  end

  // Register victim reads and write-back entries only where rows are written
  // back. The retirement's fill is registered in both builds.
  if (Training) begin : g_write_back
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        da_ret_o       <= '0;
        da_maint_o     <= '0;
        wb_alloc_o     <= '0;
        wb_forward_o   <= '0;
      end else begin
        da_ret_o       <= da_ret_d;
        da_maint_o     <= da_maint_d;
        wb_alloc_o     <= wb_alloc_d;
        wb_forward_o   <= wb_forward_d;
      end
    end
  end else begin : g_no_write_back
    da_op_t fill_op_q;
    logic   unused_write_back;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_op_q <= '0;
      end else begin
        fill_op_q <= da_ret_d[1];
      end
    end

    assign da_ret_o          = {fill_op_q, da_op_t'('0)};
    assign da_maint_o        = '0;
    assign wb_alloc_o        = '0;
    assign wb_forward_o      = '0;
    assign unused_write_back = ^{da_ret_d[0], da_maint_d, wb_alloc_d, wb_forward_d};
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Count cycles since the last slot
  logic [GapW-1:0] slot_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_gap_q <= GapW'(SlotCycles);
    end else if (slot_i.valid) begin
      slot_gap_q <= GapW'(1);
    end else if (slot_gap_q < GapW'(SlotCycles)) begin
      slot_gap_q <= slot_gap_q + 1'b1;
    end
  end

  `BZT_ASSERT(SlotSpacing, slot_i.valid |-> (slot_gap_q >= GapW'(SlotCycles)))
  `BZT_ASSERT(SlotOneKind, slot_i.valid |-> !(slot_i.req_valid && slot_i.maint_valid))
  `BZT_ASSERT(SetFollowsSlot, (slot_s1_q.valid && slot_s1_q.req_valid) |-> set_i.valid)
  `BZT_ASSERT(KeyInfoFollowsSet, req_s2 |-> key_info_i.valid)
  `BZT_ASSERT(SetInRange,
              read_en |-> (32'(slot_s1_q.maint_valid ? step_s1_q.set : set_i.set) < NumSets))
  `BZT_ASSERT(RamOneAccess, !(ret_write && (ret_read || read_en)) && !(ret_read && read_en))
  `BZT_ASSERT(RetireWayReserved,
              (ret_take && retire_i.has_way) |-> reserved_q[ret_set][retire_i.way])
  `BZT_ASSERT(RetireFreeWayStaysFree,
              (ret_take && retire_i.has_way && !retire_i.victim_valid) |-> !ret_victim_valid)
  // The victim key is kept for the write-back only, so the inference build
  // relies on the reservation check above
  if (Training) begin : g_victim_key_check
    `BZT_ASSERT(
        RetireVictimKey,
        (ret_write && ret_s3_q.victim_valid) |-> (ram_rdata[ret_s3_q.way] == ret_s3_q.victim_key))
  end
  `BZT_ASSERT(OneHit, req_s2 |-> $onehot0(hit_vec))
  `BZT_ASSERT(AllocInMask, (is_alloc && victim_has_way) |-> req_mask[victim_way])
  `BZT_ASSERT(VictimNotReserved, (is_alloc && victim_has_way) |-> !reserved_s2_q[victim_way])
  `BZT_ASSERT(OneWbAllocPerSlot, !(ret_took_wb && maint_take))
  `BZT_ASSERT_KNOWN(KnownMshrCmd, mshr_cmd_o.valid)
  `BZT_ASSERT_KNOWN(KnownDaOps, {da_req_o.valid, da_ret_o[0].valid, da_ret_o[1].valid,
                                 da_maint_o.valid})
  `BZT_ASSERT_KNOWN(KnownWb, {wb_alloc_o.valid, wb_forward_o.valid})
  `BZT_ASSERT_KNOWN(KnownDone, {done_o.valid, effect_o.valid, retire_ack_o.valid, maint_ack_o.valid
                    })

  // mshr offers a changed row only while an entry is free for it
  `BZT_ASSERT(
      RetireChangedHasEntry,
      (ret_take && Training && retire_i.changed && !retire_i.fill_error && (ret_victim_wb || !ret_install)) |-> ret_wb_ok)

`ifndef SYNTHESIS
  // Check that a key sits in at most one way, at the decision and after the
  // retirement's key write
  logic decision_duplicate;
  logic write_duplicate;

  always_comb begin
    decision_duplicate = 1'b0;
    write_duplicate    = 1'b0;
    for (int first = 0; first < NumWays; first++) begin
      for (int second = first + 1; second < NumWays; second++) begin
        if (valid_s2_q[first] && valid_s2_q[second] && (keys[first] == keys[second])) begin
          decision_duplicate = 1'b1;
        end
        if (valid_q[ret_s3_q.set[SetIdxW-1:0]][first] &&
            valid_q[ret_s3_q.set[SetIdxW-1:0]][second] &&
            (ram_wdata[first] == ram_wdata[second])) begin
          write_duplicate = 1'b1;
        end
      end
    end
  end

  `BZT_ASSERT(KeyOnceAtDecision, (req_s2 || maint_s2) |-> !decision_duplicate)
  `BZT_ASSERT(KeyOnceAfterWrite, ret_write |-> !write_duplicate)
`endif

  // Keep the fields that this unit does not read
  logic unused_inputs;
  assign unused_inputs = ^{retire_i.addr, key_info_i.slot, key_info_i.set,
                           key_info_i.sketch_idx, set_i.valid, desc_i, tenant_cfg_i,
                           issue.tag, ret_s3_q};

endmodule

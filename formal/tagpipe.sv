// Tagpipe proof harness

module bzt_tagpipe_formal
  import bzt_pkg::*;
#(
    parameter int unsigned NumTenants = 2,
    parameter int unsigned NumSets = 4,
    parameter int unsigned NumWays = 4,
    parameter int unsigned NumMshrs = 4
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input slot_t                            slot_any,
    input maint_step_t                      step_any,
    input logic        [               1:0] retire_pick_any,
    input logic                             retire_offer_any,
    input logic                             admit_any,
    input logic                             changed_any,
    input logic                             fill_error_any,
    input wb_match_t                        wb_match_any,
    input kh_check_e                        check_any,
    input descriptor_t [               1:0] desc_any,
    input way_mask_t   [    NumTenants-1:0] mask_any,
    input logic        [    NumTenants-1:0] wb_free_any,
    input wb_id_t                           wb_free_id_any
);

  localparam int unsigned SetIdxW = $clog2(NumSets);
  localparam int unsigned MshrIdxW = $clog2(NumMshrs);
  localparam int unsigned KeyRows = 16;
  localparam int unsigned KeyTables = 2;

  typedef logic [MshrIdxW-1:0] mshr_idx_t;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------

  logic init_q = 1'b1;
  logic [7:0] cycle_q = '0;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    cycle_q <= cycle_q + 1'b1;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // ---------------------------------------------------------------------------
  // Slots: four cycles apart, one kind each, on a few keys
  // ---------------------------------------------------------------------------

  logic [2:0] gap_q;
  slot_t      slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= 3'd4;
    end else if (slot.valid) begin
      gap_q <= 3'd1;
    end else if (gap_q < 3'd4) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  assign slot = slot_any;

  always_comb begin
    if (slot.valid) begin
      assume (rst_ni);
      assume (gap_q >= 3'd4);
      assume (!(slot.req_valid && slot.maint_valid));
    end
    assume (32'(slot.issue.tenant) < NumTenants);
    assume (32'(slot.issue.key.table_id) < KeyTables);
    assume (32'(slot.issue.key.row) < KeyRows);
    assume (32'(step_any.set) < NumSets);
  end

  // ---------------------------------------------------------------------------
  // MSHRs as mshr shows them: allocated at the decision, closed by the slot
  // that takes their retirement
  // ---------------------------------------------------------------------------

  mshr_cmd_t              mshr_cmd;
  logic    [NumMshrs-1:0] mshr_valid_q;
  key_t    [NumMshrs-1:0] mshr_key_q;
  tenant_t [NumMshrs-1:0] mshr_tenant_q;
  set_t    [NumMshrs-1:0] mshr_set_q;
  logic    [NumMshrs-1:0] mshr_has_way_q;
  way_t    [NumMshrs-1:0] mshr_way_q;
  logic    [NumMshrs-1:0] mshr_victim_valid_q;
  key_t    [NumMshrs-1:0] mshr_victim_key_q;
  retire_t                retire;
  mshr_idx_t              retire_id;
  logic                   retire_take;
  mshr_idx_t              free_id;
  logic                   free_any;
  mshr_match_t            match_q;

  assign retire_id   = mshr_idx_t'(retire_pick_any);
  assign retire_take = slot.valid && retire.valid;

  always_comb begin
    retire              = '0;
    retire.valid        = retire_offer_any && mshr_valid_q[retire_id];
    retire.mshr_id      = mshr_id_t'(retire_id);
    retire.tenant       = mshr_tenant_q[retire_id];
    retire.key          = mshr_key_q[retire_id];
    retire.set          = mshr_set_q[retire_id];
    retire.has_way      = mshr_has_way_q[retire_id];
    retire.way          = mshr_way_q[retire_id];
    retire.victim_valid = mshr_victim_valid_q[retire_id];
    retire.victim_key   = mshr_victim_key_q[retire_id];
    retire.admit        = admit_any;
    retire.changed      = changed_any;
    retire.fill_error   = fill_error_any;
  end

  // A changed row is offered only while its tenant has a write-back entry
  always_comb begin
    if (retire.valid && changed_any && !fill_error_any) begin
      assume (wb_free_any[retire.tenant[0]]);
    end
  end

  always_comb begin
    free_id  = '0;
    free_any = 1'b0;
    for (int entry = NumMshrs - 1; entry >= 0; entry--) begin
      if (!mshr_valid_q[entry]) begin
        free_id  = mshr_idx_t'(entry);
        free_any = 1'b1;
      end
    end
  end

  // A request issues only with an MSHR reserved for it
  always_comb begin
    if (slot.valid && slot.req_valid) assume (free_any);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_valid_q <= '0;
    end else begin
      if (retire_take) mshr_valid_q[retire_id] <= 1'b0;
      if (mshr_cmd.valid && (mshr_cmd.cmd == MSHR_CMD_ALLOC)) begin
        mshr_valid_q[mshr_idx_t'(mshr_cmd.mshr_id)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mshr_cmd.valid && (mshr_cmd.cmd == MSHR_CMD_ALLOC)) begin
      mshr_key_q[mshr_idx_t'(mshr_cmd.mshr_id)]          <= mshr_cmd.key;
      mshr_tenant_q[mshr_idx_t'(mshr_cmd.mshr_id)]       <= mshr_cmd.tenant;
      mshr_set_q[mshr_idx_t'(mshr_cmd.mshr_id)]          <= mshr_cmd.set;
      mshr_has_way_q[mshr_idx_t'(mshr_cmd.mshr_id)]      <= mshr_cmd.has_way;
      mshr_way_q[mshr_idx_t'(mshr_cmd.mshr_id)]          <= mshr_cmd.way;
      mshr_victim_valid_q[mshr_idx_t'(mshr_cmd.mshr_id)] <= mshr_cmd.victim_valid;
      mshr_victim_key_q[mshr_idx_t'(mshr_cmd.mshr_id)]   <= mshr_cmd.victim_key;
    end
  end

  // Answer the key match one cycle after the slot, without the entry that
  // the slot retires
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else begin
      match_q <= '0;
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (slot.valid && slot.req_valid && mshr_valid_q[entry] &&
            (mshr_key_q[entry] == slot.issue.key) &&
            !(retire_take && (retire_id == mshr_idx_t'(entry)))) begin
          match_q.hit     <= 1'b1;
          match_q.mshr_id <= mshr_id_t'(entry);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // keyhash: the set one cycle after the slot, the checks one cycle later
  // ---------------------------------------------------------------------------

  slot_t     slot_s1_q;
  slot_t     slot_s2_q;
  set_sel_t  set_sel;
  key_info_t key_info;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_s1_q <= '0;
      slot_s2_q <= '0;
    end else begin
      slot_s1_q <= slot;
      slot_s2_q <= slot_s1_q;
    end
  end

  always_comb begin
    set_sel       = '0;
    set_sel.valid = slot_s1_q.valid && slot_s1_q.req_valid;
    set_sel.set   = set_t'(h3_set(slot_s1_q.issue.key) & set_t'(NumSets - 1));
    key_info       = '0;
    key_info.valid = slot_s2_q.valid && slot_s2_q.req_valid;
    key_info.slot  = slot_s2_q;
    key_info.set   = set_t'(h3_set(slot_s2_q.issue.key) & set_t'(NumSets - 1));
    key_info.check = check_any;
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  descriptor_t [NumTables-1:0] desc;
  tenant_cfg_t [NumTenants-1:0] tenant_cfg;

  always_comb begin
    desc = '0;
    desc[0] = desc_any[0];
    desc[1] = desc_any[1];
    tenant_cfg = '0;
    for (int tenant = 0; tenant < NumTenants; tenant++) begin
      tenant_cfg[tenant].way_mask = mask_any[tenant];
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  bzt_tagpipe #(
      .NumTenants(NumTenants),
      .NumSets   (NumSets),
      .NumWays   (NumWays),
      .Training  (1'b1)
  ) u_tagpipe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_i        (slot),
      .retire_i      (retire),
      .maint_step_i  (step_any),
      .set_i         (set_sel),
      .mshr_match_i  (match_q),
      .wb_match_i    (wb_match_any),
      .key_info_i    (key_info),
      .desc_i        (desc),
      .tenant_cfg_i  (tenant_cfg),
      .wb_free_i     (wb_free_any),
      .wb_free_id_i  (wb_free_id_any),
      .mshr_free_id_i(mshr_id_t'(free_id)),
      .retire_ack_o  (),
      .mshr_cmd_o    (mshr_cmd),
      .da_req_o      (),
      .da_ret_o      (),
      .da_maint_o    (),
      .wb_alloc_o    (),
      .wb_forward_o(),
      .admit_req_o   (),
      .victim_key_o  (),
      .done_o        (),
      .maint_ack_o   (),
      .effect_o      (),
      .ctr_hit_o     (),
      .ctr_miss_o    (),
      .ctr_decerr_o  ()
  );

  // ---------------------------------------------------------------------------
  // The MSHR model agrees with the rules' record of open MSHRs
  // ---------------------------------------------------------------------------

  // Hold the two copies equal, the keys in the range that slots use and
  // one slot in the pipeline, because an induction step starts from any state
  always_comb begin
    if (rst_ni) begin
      assert (slot_s1_q == u_tagpipe.slot_s1_q);
      assert (slot_s2_q == u_tagpipe.slot_s2_q);
      if (slot_s1_q.valid) assert (gap_q == 3'd1);
      if (slot_s2_q.valid) assert (gap_q == 3'd2);
      if (u_tagpipe.ret_s3_q.valid || u_tagpipe.way_wr_q || mshr_cmd.valid) begin
        assert (gap_q == 3'd3);
      end
      assert (mshr_valid_q == u_tagpipe.u_rules.open_q);
      for (int entry = 0; entry < NumMshrs; entry++) begin
        if (mshr_valid_q[entry]) begin
          assert (mshr_key_q[entry] == u_tagpipe.u_rules.open_key_q[entry]);
          assert (mshr_has_way_q[entry] == u_tagpipe.u_rules.open_has_way_q[entry]);
          assert (mshr_set_q[entry][SetIdxW-1:0] == u_tagpipe.u_rules.open_set_q[entry]);
          assert (mshr_way_q[entry] == u_tagpipe.u_rules.open_way_q[entry]);
          assert ((32'(mshr_key_q[entry].table_id) < KeyTables) &&
                  (32'(mshr_key_q[entry].row) < KeyRows));
        end
      end
      for (int set = 0; set < NumSets; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          if (u_tagpipe.valid_q[set][way]) begin
            assert ((32'(u_tagpipe.u_rules.resident_q[set][way].table_id) < KeyTables) &&
                    (32'(u_tagpipe.u_rules.resident_q[set][way].row) < KeyRows));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability of the rule triggers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      FullDepth: cover (cycle_q == 8'(`COVER_DEPTH - 2));
      cover (mshr_cmd.valid && (mshr_cmd.cmd == MSHR_CMD_MERGE));
      cover (mshr_cmd.valid && (mshr_cmd.cmd == MSHR_CMD_ALLOC) && mshr_cmd.victim_valid);
      cover (mshr_cmd.valid && (mshr_cmd.cmd == MSHR_CMD_ALLOC) && !mshr_cmd.has_way);
      cover (u_tagpipe.ret_allocate && u_tagpipe.ret_victim_valid);
      cover (u_tagpipe.req_s2 && u_tagpipe.tag_hit && u_tagpipe.patch_s2_q);
    end
  end

endmodule

bind bzt_tagpipe bzt_tagpipe_rules #(
    .NumTenants(NumTenants),
    .NumSets   (NumSets),
    .NumWays   (NumWays),
    .NumMshrs  (4),
    .FullCheck (1'b1)
) u_rules (
    `include "bzt_tagpipe_ports.svh"
);

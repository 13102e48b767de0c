// Prediction stages S0 to S2 with their overrides and the FTQ write.
module bkw_pred_pipe
  import bkw_pkg::*;
#(
    parameter bkw_cfg_t Cfg = BKW_CFG,
    parameter type ctx_t = bkw_ctx_t,
    parameter type redirect_t = bkw_redirect_t,
    parameter type ftq_wr_t = bkw_ftq_wr_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  ctx_t                              ctx_i,
    input  bkw_sweep_t                        sweep_i,
    output bkw_rd_req_t                       s0_blk_o,
    output bkw_rd_req_t                       s1_blk_o,
    output bkw_rd_req_t                       early_rd_o,
    output bkw_rd_req_t                       bim_rd_o,
    output bkw_rd_req_t                       late_rd_o,
    output bkw_rd_req_t                       ubtb_lookup_o,
    input  bkw_ubtb_resp_t                    ubtb_resp_i,
    output bkw_ubtb_train_t                   ubtb_train_o,
    output bkw_s1_dir_rd_t                    s1_dir_rd_o,
    input  bkw_s1_dir_resp_t                  s1_dir_resp_i,
    output bkw_s1_dir_wr_t                    s1_dir_wr_o,
    output bkw_s1_dir_rd_t                    veto_rd_o,
    input  bkw_s1_dir_resp_t                  veto_resp_i,
    input  bkw_btb_resp_t                     btb_resp_i,
    input  bkw_bim_row_t                      bim_row_i,
    input  bkw_spec_t                         spec_i,
    input  path_t                             path_reg_i,        // spec_i without the repair
    input  imli_t                             imli_reg_i,
    input  bkw_leave_t                        leave_i,
    output bkw_hist_upd_t                     hist_other_o,      // the choice without S1's redirect
    output bkw_hist_upd_t                     hist_s1_o,         // valid in an S1 redirect
    output bkw_upd_src_t                      ras_upd_src_o,
    input  logic                              alloc_ready_i,
    input  ftq_idx_t                          alloc_idx_i,
    output ftq_wr_t                           ftq_wr_o,
    input  redirect_t                         be_redirect_i,
    input  logic                              stall_early_i,
    input  logic                              stall_late_i,
    output bkw_tage_req_t                     tage_req_o,
    output logic            [            1:0] tage_base_dir_o,
    input  bkw_tage_meta_t                    tage_meta_i,
    output bkw_sc_rd_t                        sc_rd_o,
    output bkw_sc_s1_t                        sc_s1_o,
    input  bkw_sc_opts_t    [            1:0] sc_opts_i,
    input  logic            [OhPositions-1:0] imli_oh_i,
    output bkw_ind_req_t                      ind_rd_o,
    input  bkw_ind_resp_t                     ind_base_i,
    input  bkw_ind_resp_t                     ind_s1_i,
    input  vaddr_t                            ras_s0_addr_i,
    output bkw_ras_ckpt_t                     ras_s1_snap_o,
    input  vaddr_t                            ras_s1_addr_i,
    output bkw_ras_ckpt_t                     ras_s2_snap_o,
    output logic                              s1_redirect_o,
    output logic                              s2_redirect_o,
    output logic                              s0_fire_o,
    output logic                              s1_fire_o,
    output logic                              s2_tage_o         // S2 holds a block that read TAGE
);

  // STAGE PAYLOADS
  typedef logic [S1DirIdxW-1:0] dir_idx_t;
  typedef logic [S1DirTagW-1:0] dir_tag_t;

  typedef struct packed {
    logic         taken;
    logic         taken_slot;
    off_t         end_off;
    vaddr_t       target;
    bkw_spec_op_t op;
  } pred_t;

  typedef struct packed {
    vaddr_t                 pc;
    priv_t                  priv;
    asid_hash_t             asid_hash;
    logic                   read;           // the early tables were read for this block
    logic                   bim_read;       // the bimodal table was read, also in a BTB sweep
    logic                   sc_read;        // the corrector was read too
    logic [OhPositions-1:0] oh;             // outcome history of the window's instruction pairs
    logic                   ind_read;       // the indirect tables were read too
    pred_t                  pred;           // micro-BTB view
    br_type_e               ubtb_type;
    dir_idx_t               dir_idx;        // S1 direction table entry and tag of the block
    dir_tag_t               dir_tag;
    bkw_s1_dir_resp_t       dir_table;
    bkw_spec_t              snap;
    bkw_leave_t             leave;
  } s1_data_t;

  typedef struct packed {
    vaddr_t             pc;
    priv_t              priv;
    asid_hash_t         asid_hash;
    pred_t              pred;             // S1 view
    bkw_slot_t [1:0]    slot;             // as the BTB gave them, for the FTQ and training
    vaddr_t [1:0]       target;           // slot targets after S1's replacements
    logic               cut;
    logic [1:0]         bim_dir;
    dir_idx_t           dir_idx;
    dir_tag_t           dir_tag;
    bkw_btb_meta_t      btb_meta;
    bkw_bim_row_t       bim_row;
    logic               tage_read;        // the tagged tables were read for this block
    bkw_ind_meta_t      ind_meta;
    logic               sc_read;
    logic [1:0]         sc_used;
    logic [1:0]         oh_j;
    logic [1:0]         oh_j1;
    bkw_sc_opts_t [1:0] sc_opts;
    bkw_spec_t          snap;
    bkw_leave_t         leave;
  } s2_data_t;

  localparam bkw_bim_row_t BimRowInit = {BimLanes{BimLaneInit}};

  // j-1 vector writes of the conditional slots up to the end of a formed block
  function automatic bkw_spec_op_t vector_op(bkw_spec_op_t op, off_t end_off, vaddr_t pc,
                                             bkw_slot_t [1:0] slot, logic [1:0] oh_j);
    bkw_spec_op_t result;
    result = op;
    for (int unsigned s = 0; s < 2; s++) begin
      result.vec_en[s]  = slot[s].valid && (slot[s].br_type == BR_COND) && (slot[s].off <= end_off);
      result.vec_idx[s] = imli_vec_index(pc, slot[s].off[OffW-1:1]);
      result.vec_bit[s] = oh_j[s];
    end
    return result;
  endfunction

  // Offsets and table rows come from bkw_pkg, so a configuration must keep its geometry.
  if (Cfg.block_bytes != BKW_CFG.block_bytes || Cfg.va_bits != BKW_CFG.va_bits) begin : g_cfg_check
    $error("bkw_pred_pipe: block size and address width are fixed by bkw_pkg");
  end

  // STAGE CONTROL
  logic     boot_q;  // first cycle after reset
  vaddr_t   pc_q;
  logic     s1_valid_q;
  logic     s2_valid_q;
  s1_data_t s1_q;
  s2_data_t s2_q;

  logic     s0_fire;
  logic     s1_fire;
  logic     s2_fire;
  logic     s1_ready;
  logic     s2_ready;
  logic     s1_needs_tage;
  logic     s1_differs;
  logic     s2_differs;
  logic     be_valid;
  logic     ftq_write;

  assign be_valid = be_redirect_i.valid;

  // The sweep row and the BTB's own read flag are meant for the tables. The
  // history takes the back-end repair straight from the FTQ. Of the base read
  // only the hit is kept, for the FTQ entry.
  logic unused_inputs;

  assign unused_inputs = ^{
    sweep_i.row, btb_resp_i.valid, be_redirect_i, ind_base_i.provider, ind_base_i.target
  };

  assign s2_fire       = s2_valid_q && alloc_ready_i;
  assign s2_ready      = !s2_valid_q || s2_fire;
  assign s1_fire       = s1_valid_q && s2_ready && !(s1_needs_tage && stall_late_i);
  assign s1_ready      = !s1_valid_q || s1_fire;
  assign s0_fire       = s1_ready && !stall_early_i;

  assign ftq_write     = s2_fire && !be_valid;
  assign s0_fire_o     = s0_fire;
  assign s1_fire_o     = s1_fire;
  assign s2_redirect_o = ftq_write && s2_differs;
  assign s1_redirect_o = s1_fire && s1_differs && !be_valid && !s2_redirect_o;

  // S0 LOOKUP
  // The boot address passes straight into the lookup in the first cycle. The micro-BTB is
  // empty then, so only the fall-through path of that cycle is a real timing path.
  vaddr_t     s0_pc;
  asid_hash_t s0_asid_hash;
  logic       tables_swept;
  pred_t      s0_pred;
  vaddr_t     s0_fall_through;
  vaddr_t     s0_branch_pc;

  // CONTEXT
  // S0 uses the context of the previous cycle, which keeps the input budget off
  // the micro-BTB compare. The back end changes the context only together with a
  // redirect, and S0 restarts one cycle later, so it always sees the new value.
  // The copy loads during reset too, so the first block has the current context.
  // The boot address is registered the same way, so S0 starts from its value in
  // the last cycle of reset.
  priv_t      ctx_priv_q;
  asid_hash_t ctx_asid_hash_q;
  vaddr_t     boot_addr_q;

  always_ff @(posedge clk_i) begin
    ctx_priv_q      <= ctx_i.priv;
    ctx_asid_hash_q <= asid_hash(ctx_i.asid);
    boot_addr_q     <= ctx_i.boot_addr;
  end

  // The boot address stays out of the micro-BTB lookup. The micro-BTB is empty
  // after reset, so a forced miss in the boot cycle changes nothing.
  logic ubtb_hit;
  logic ubtb_veto;
  logic s0_hit;  // a micro-BTB hit that the S1 direction table does not veto

  assign s0_pc = boot_q ? boot_addr_q : pc_q;
  assign s0_asid_hash = ctx_asid_hash_q;
  assign tables_swept = group_closed(sweep_i, GRP_BTB) || group_closed(sweep_i, GRP_BIM);
  assign ubtb_hit = ubtb_resp_i.hit && !boot_q;
  assign s0_hit = ubtb_hit && !ubtb_veto;

  assign ubtb_lookup_o = '{valid: !boot_q, pc: pc_q, priv: ctx_priv_q, asid_hash: s0_asid_hash};
  assign s0_blk_o = '{valid: 1'b1, pc: s0_pc, priv: ctx_priv_q, asid_hash: s0_asid_hash};
  assign early_rd_o = '{
          valid: s0_fire && !tables_swept,
          pc: s0_pc,
          priv: ctx_priv_q,
          asid_hash: s0_asid_hash
      };

  // The bimodal row is read while its own group is open, so a block predicted during a sweep of
  // the BTB group alone saves the row as it stands and its training keeps the other lanes.
  assign bim_rd_o = '{
          valid: s0_fire && !group_closed(sweep_i, GRP_BIM),
          pc: s0_pc,
          priv: ctx_priv_q,
          asid_hash: s0_asid_hash
      };

  // The S1 direction table is read with the early tables, at the path and IMLI count of the
  // state that becomes the block's snapshot
  assign s1_dir_rd_o = '{
          valid: early_rd_o.valid,
          idx: s1_dir_index(s0_pc, spec_i.path, spec_i.imli),
          tag: s1_dir_tag(s0_pc)
      };

  // MICRO-BTB VETO
  // The veto read is indexed with the registered path and IMLI count, so the back-end repair
  // stays off the next-PC loop. Only in the cycle after a back-end redirect does the state
  // differ from S0's, and the read is turned off then. It leaves out s0_fire and the stalls as
  // well, because a block that does not fire uses no prediction. The boot cycle, which has no
  // micro-BTB hit, reads at pc_q as the lookup does.
  logic       repair_pending_q;
  logic [1:0] veto_slot;  // the table calls this slot not taken on a stable entry

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_pending_q <= 1'b0;
    end else begin
      repair_pending_q <= be_valid;
    end
  end

  assign veto_rd_o = '{
          valid: !repair_pending_q && !tables_swept,
          idx: s1_dir_index(pc_q, path_reg_i, imli_reg_i),
          tag: s1_dir_tag(pc_q)
      };

  assign veto_slot = (veto_resp_i.hit && veto_resp_i.stable && !group_closed(sweep_i, GRP_TAGE)) ?
      ~veto_resp_i.dir : 2'b00;
  assign ubtb_veto = (ubtb_resp_i.br_type == BR_COND) && veto_slot[ubtb_resp_i.taken_slot];

  logic s0_sc_read;

  assign s0_sc_read = !tables_swept && !group_closed(sweep_i, GRP_SC);
  assign sc_rd_o = '{
          valid: s0_fire && s0_sc_read,
          pc: s0_pc,
          imli: spec_i.imli,
          fold: spec_i.folds.sc_idx
      };

  // The indirect tables are indexed with the block's snapshot, which is S0's state
  logic s0_ind_read;

  assign s0_ind_read = !tables_swept && !group_closed(sweep_i, GRP_IND);
  assign ind_rd_o = '{
          valid: s0_fire && s0_ind_read,
          pc: s0_pc,
          priv: ctx_priv_q,
          asid_hash: s0_asid_hash,
          folds: spec_i.folds,
          path: spec_i.path
      };

  // S0 NEXT PC
  // The return address only carries into the window bits, so it picks the
  // fall-through window instead of adding after the micro-BTB compare.
  localparam logic [WinLsb:0] RvcStep = 2;
  localparam logic [WinLsb:0] InsnStep = 4;

  logic   [WinLsb:0] s0_ret_low;
  vaddr_t            s0_ret_addr;
  vaddr_t            s0_hit_target;

  assign s0_fall_through = next_window(s0_pc);
  assign s0_branch_pc = slot_pc(s0_pc, ubtb_resp_i.end_off);
  assign s0_ret_low = {1'b0, ubtb_resp_i.end_off, 1'b0} + (ubtb_resp_i.rvc ? RvcStep : InsnStep);
  assign s0_ret_addr = {
    s0_ret_low[WinLsb] ? s0_fall_through[VaW-1:WinLsb] : s0_pc[VaW-1:WinLsb], s0_ret_low[WinLsb-1:0]
  };

  // The return address is read from the speculative state beside the micro-BTB compare, and
  // only the hit's type picks it.
  assign s0_hit_target = (ubtb_resp_i.br_type == BR_RET) ? ras_s0_addr_i : ubtb_resp_i.target;

  // A vetoed hit clears the IMLI count as a matching entry with a low counter does. The
  // micro-BTB gives imli_inc for hits only, so the term is zero for every other miss.
  logic s0_miss_clear;

  assign s0_miss_clear = ubtb_resp_i.imli_clear || ubtb_resp_i.imli_inc;

  always_comb begin
    s0_pred = '0;
    if (s0_hit) begin
      s0_pred.taken = 1'b1;
      s0_pred.taken_slot = ubtb_resp_i.taken_slot;
      s0_pred.end_off = ubtb_resp_i.end_off;
      s0_pred.target = s0_hit_target;
      s0_pred.op.valid = 1'b1;
      s0_pred.op.taken = 1'b1;
      s0_pred.op.br_pc = s0_branch_pc;
      s0_pred.op.target = s0_hit_target;
      s0_pred.op.call = is_call(ubtb_resp_i.br_type);
      s0_pred.op.ret = ubtb_resp_i.br_type == BR_RET;
      s0_pred.op.imli_clear = ubtb_resp_i.imli_clear;
      s0_pred.op.imli_inc = ubtb_resp_i.imli_inc;
      if (s0_pred.op.call) begin
        s0_pred.op.ret_addr = s0_ret_addr;
      end
    end else begin
      s0_pred.end_off = '1;
      s0_pred.target = s0_fall_through;
      s0_pred.op.valid = s0_miss_clear;
      s0_pred.op.imli_clear = s0_miss_clear;
    end
  end

  // S1 SLOTS AND DIRECTIONS
  bkw_slot_t     [1:0] s1_slot;
  logic                s1_cut;
  bkw_btb_meta_t       s1_btb_meta;
  bkw_bim_row_t        s1_bim_row;
  logic          [1:0] s1_bim_dir;
  logic          [1:0] s1_dir;
  logic                s1_confirmed;
  pred_t               s1_pred;

  always_comb begin
    if (s1_q.read) begin
      s1_slot     = btb_resp_i.slot;
      s1_cut      = btb_resp_i.cut;
      s1_btb_meta = btb_resp_i.meta;
    end else begin
      s1_slot     = '0;
      s1_cut      = 1'b0;
      s1_btb_meta = '0;
    end
    s1_bim_row = s1_q.bim_read ? bim_row_i : BimRowInit;
  end

  // S1 TARGETS
  // A return takes the return address of the snapshot, and the indirect slot the target of the
  // indirect read when the tagged tables or the base hit. Both come from registers and replace
  // the BTB target only late.
  logic   [1:0] s1_ind_slot;
  logic         s1_base_hit;
  logic         s1_ind_hit;
  logic   [1:0] s1_is_ret;
  logic   [1:0] s1_patch_en;
  vaddr_t [1:0] s1_patch_target;
  vaddr_t [1:0] s1_target;
  logic   [1:0] s1_target_match;

  bkw_ind_meta_t s1_ind_meta;

  assign s1_base_hit   = s1_q.ind_read && ind_base_i.hit;
  assign s1_ind_hit    = s1_q.ind_read && ind_s1_i.hit;
  assign s1_ind_meta   = '{
          base_read: s1_q.ind_read,
          base_hit: s1_base_hit,
          tagged_read: s1_q.ind_read,
          provider: s1_q.ind_read ? ind_s1_i.provider : '0
      };
  assign ras_s1_snap_o = s1_q.snap.ras;
  assign ras_s2_snap_o = s2_q.snap.ras;

  always_comb begin
    s1_ind_slot[0] = s1_slot[0].valid && is_indirect(s1_slot[0].br_type);
    s1_ind_slot[1] = s1_slot[1].valid && is_indirect(s1_slot[1].br_type) && !s1_ind_slot[0];
    for (int unsigned s = 0; s < 2; s++) begin
      s1_is_ret[s] = s1_slot[s].valid && (s1_slot[s].br_type == BR_RET);
      s1_patch_en[s] = s1_is_ret[s] || (s1_ind_slot[s] && s1_ind_hit);
      s1_patch_target[s] = s1_is_ret[s] ? ras_s1_addr_i : ind_s1_i.target;
      s1_target[s] = s1_patch_en[s] ? s1_patch_target[s] : s1_slot[s].target;
    end
  end

  // A micro-BTB hit that the BTB confirms keeps its own directions up to its end offset, so
  // that only S2 may overturn a correct hit. Other conditional slots of a block that reads the
  // tagged tables follow the S1 direction table when it hits, and the rest the bimodal table.
  logic s1_table_used;

  assign s1_table_used = s1_needs_tage && s1_q.dir_table.hit;

  always_comb begin
    s1_confirmed = 1'b0;
    for (int s = 0; s < 2; s++) begin
      s1_bim_dir[s] = s1_bim_row[s1_slot[s].off[OffW-1:2]][3'(s1_slot[s].off[1:0])];
      if (s1_q.pred.taken && s1_slot[s].valid && (s1_slot[s].off == s1_q.pred.end_off) &&
          (s1_slot[s].br_type == s1_q.ubtb_type) && s1_target_match[s]) begin
        s1_confirmed = 1'b1;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (s1_confirmed && (s1_slot[s].off <= s1_q.pred.end_off)) begin
        s1_dir[s] = s1_slot[s].off == s1_q.pred.end_off;
      end else if (s1_table_used) begin
        s1_dir[s] = s1_q.dir_table.dir[s];
      end else begin
        s1_dir[s] = s1_bim_dir[s];
      end
    end
  end

  // The block and its compare with S0 are formed for all four direction pairs straight from
  // the BTB slots. The directions, which wait for the bimodal lane select and the micro-BTB
  // check, only pick one.
  pred_t        [3:0] s1_option;
  logic         [3:0] s1_option_differs;
  logic         [3:0] s1_option_taken;
  logic         [3:0] s1_option_taken_slot;
  off_t         [3:0] s1_option_end_off;
  vaddr_t       [3:0] s1_option_target;
  bkw_spec_op_t [3:0] s1_option_op;

  bkw_pred_options u_s1_options (
      .pc_i             (s1_q.pc),
      .slot_i           (s1_slot),
      .cut_i            (s1_cut),
      .patch_en_i       (s1_patch_en),
      .patch_target_i   (s1_patch_target),
      .prev_taken_i     (s1_q.pred.taken),
      .prev_taken_slot_i(s1_q.pred.taken_slot),
      .prev_end_off_i   (s1_q.pred.end_off),
      .prev_target_i    (s1_q.pred.target),
      .prev_op_i        (s1_q.pred.op),
      .taken_o          (s1_option_taken),
      .taken_slot_o     (s1_option_taken_slot),
      .end_off_o        (s1_option_end_off),
      .target_o         (s1_option_target),
      .op_o             (s1_option_op),
      .differs_o        (s1_option_differs),
      .target_match_o   (s1_target_match)
  );

  for (genvar d = 0; d < 4; d++) begin : g_s1_option
    assign s1_option[d] = '{
            taken: s1_option_taken[d],
            taken_slot: s1_option_taken_slot[d],
            end_off: s1_option_end_off[d],
            target: s1_option_target[d],
            op: s1_option_op[d]
        };
  end

  // The vector writes are known from S1 on and are left out of the compare with S0
  logic [1:0] s1_oh_j;
  logic [1:0] s1_oh_j1;
  bkw_spec_op_t s1_op;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      logic [2:0] pos;
      pos = s1_slot[s].off[OffW-1:1];
      s1_oh_j[s] = s1_slot[s].valid && s1_q.oh[pos];
      s1_oh_j1[s] = s1_slot[s].valid && s1_q.snap.imli_vec[imli_vec_index(s1_q.pc, pos)];
    end
  end

  assign s1_pred    = s1_option[s1_dir];
  assign s1_op      = vector_op(s1_pred.op, s1_pred.end_off, s1_q.pc, s1_slot, s1_oh_j);
  assign s1_differs = s1_option_differs[s1_dir];

  // S1 LATE READ
  // BTB candidates never lie before the start offset, so any conditional slot asks for the
  // tagged tables.
  always_comb begin
    s1_needs_tage = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (s1_slot[s].valid && (s1_slot[s].br_type == BR_COND)) begin
        s1_needs_tage = 1'b1;
      end
    end
    s1_needs_tage = s1_needs_tage && !group_closed(sweep_i, GRP_TAGE);
  end

  assign s1_blk_o = '{
          valid: s1_valid_q && s1_needs_tage,
          pc: s1_q.pc,
          priv: s1_q.priv,
          asid_hash: s1_q.asid_hash
      };

  always_comb begin
    late_rd_o       = s1_blk_o;
    late_rd_o.valid = s1_fire && s1_needs_tage;
  end

  // S1 CORRECTOR
  always_comb begin
    sc_s1_o = '0;
    for (int unsigned s = 0; s < 2; s++) begin
      sc_s1_o.used[s] = s1_q.sc_read && s1_needs_tage && s1_slot[s].valid &&
                        (s1_slot[s].br_type == BR_COND);
      sc_s1_o.oh_j[s] = s1_oh_j[s];
      sc_s1_o.oh_j1[s] = s1_oh_j1[s];
    end
  end

  assign tage_req_o = '{
          valid: s1_blk_o.valid,
          pc: s1_q.pc,
          folds: s1_q.snap.folds,
          path: s1_q.snap.path
      };

  // S2 FINAL PREDICTION
  // The block and its compare with S1 are formed for all four direction pairs from registers,
  // in parallel with the tagged reads. The TAGE directions arrive late and only pick one.
  bkw_slot_t    [1:0] s2_slot;
  pred_t        [3:0] s2_option;
  logic         [3:0] s2_option_differs;
  logic         [3:0] s2_option_taken;
  logic         [3:0] s2_option_taken_slot;
  off_t         [3:0] s2_option_end_off;
  vaddr_t       [3:0] s2_option_target;
  bkw_spec_op_t [3:0] s2_option_op;
  logic         [1:0] s2_target_match;
  logic         [1:0] s2_dir;
  pred_t              s2_pred;
  bkw_spec_op_t       s2_op;

  always_comb begin
    for (int unsigned s = 0; s < 2; s++) begin
      s2_slot[s] = s2_q.slot[s];
      s2_slot[s].target = s2_q.target[s];
    end
  end

  // S2 keeps the targets that S1 gave its slots
  bkw_pred_options u_s2_options (
      .pc_i             (s2_q.pc),
      .slot_i           (s2_slot),
      .cut_i            (s2_q.cut),
      .patch_en_i       ('0),
      .patch_target_i   ('0),
      .prev_taken_i     (s2_q.pred.taken),
      .prev_taken_slot_i(s2_q.pred.taken_slot),
      .prev_end_off_i   (s2_q.pred.end_off),
      .prev_target_i    (s2_q.pred.target),
      .prev_op_i        (s2_q.pred.op),
      .taken_o          (s2_option_taken),
      .taken_slot_o     (s2_option_taken_slot),
      .end_off_o        (s2_option_end_off),
      .target_o         (s2_option_target),
      .op_o             (s2_option_op),
      .differs_o        (s2_option_differs),
      .target_match_o   (s2_target_match)
  );

  // S2 needs no slot compare with the micro-BTB
  logic unused_s2_match;

  assign unused_s2_match = ^s2_target_match;

  for (genvar d = 0; d < 4; d++) begin : g_s2_option
    assign s2_option[d] = '{
            taken: s2_option_taken[d],
            taken_slot: s2_option_taken_slot[d],
            end_off: s2_option_end_off[d],
            target: s2_option_target[d],
            op: s2_option_op[d]
        };
  end

  assign tage_base_dir_o = s2_q.bim_dir;

  bkw_sc_meta_t s2_sc_meta;

  bkw_pred_dir u_s2_dir (
      .sc_read_i  (s2_q.sc_read),
      .sc_used_i  (s2_q.sc_used),
      .sc_opts_i  (s2_q.sc_opts),
      .oh_j_i     (s2_q.oh_j),
      .oh_j1_i    (s2_q.oh_j1),
      .tage_read_i(s2_q.tage_read),
      .tage_meta_i(tage_meta_i),
      .bim_dir_i  (s2_q.bim_dir),
      .dir_o      (s2_dir),
      .sc_meta_o  (s2_sc_meta)
  );

  assign s2_pred    = s2_option[s2_dir];
  assign s2_op      = vector_op(s2_pred.op, s2_pred.end_off, s2_q.pc, s2_q.slot, s2_q.oh_j);
  assign s2_differs = s2_option_differs[s2_dir];

  // SWEEP MARK
  // The stage payloads load only when a stage takes a block, so the mark of a block held in S1
  // or S2 gathers the sweep cycles in registers of its own.
  logic s0_swept;
  logic s1_swept;
  logic s2_swept;
  logic s1_swept_q;
  logic s2_swept_q;

  assign s0_swept = sweep_i.active[GRP_BTB] || sweep_i.active[GRP_BIM];
  assign s1_swept = s1_swept_q || sweep_i.active[GRP_BTB];
  assign s2_swept = s2_swept_q || sweep_i.active[GRP_BTB];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_swept_q <= 1'b0;
      s2_swept_q <= 1'b0;
    end else begin
      s1_swept_q <= s0_fire ? s0_swept : s1_swept;
      s2_swept_q <= s1_fire ? s1_swept : s2_swept;
    end
  end

  // S2 FTQ WRITE
  br_type_e taken_type;
  logic     taken_rvc;

  assign taken_type = s2_q.slot[s2_pred.taken_slot].br_type;
  assign taken_rvc  = s2_q.slot[s2_pred.taken_slot].rvc;

  always_comb begin
    ftq_wr_o = '0;
    ftq_wr_o.valid = ftq_write;
    ftq_wr_o.idx = alloc_idx_i;
    ftq_wr_o.entry.block.start_pc = s2_q.pc;
    ftq_wr_o.entry.block.end_off = s2_pred.end_off;
    ftq_wr_o.entry.block.taken = s2_pred.taken;
    ftq_wr_o.entry.block.taken_slot = s2_pred.taken_slot;
    ftq_wr_o.entry.block.target = s2_pred.target;
    ftq_wr_o.entry.block.cut = s2_q.cut && !s2_pred.taken;
    ftq_wr_o.entry.block.slot = s2_q.slot;
    ftq_wr_o.entry.block.priv = s2_q.priv;
    ftq_wr_o.entry.block.asid_hash = s2_q.asid_hash;
    ftq_wr_o.entry.meta.btb = sweep_i.active[GRP_BTB] ? '0 : s2_q.btb_meta;
    ftq_wr_o.entry.meta.btb.swept = s2_swept;
    ftq_wr_o.entry.meta.bim = sweep_i.active[GRP_BIM] ? BimRowInit : s2_q.bim_row;
    ftq_wr_o.entry.meta.tage = s2_q.tage_read ? tage_meta_i : '0;
    ftq_wr_o.entry.meta.sc = s2_sc_meta;
    ftq_wr_o.entry.meta.ind = s2_q.ind_meta;
    ftq_wr_o.entry.ckpt = s2_q.snap;
    ftq_wr_o.entry.leave = s2_q.leave;
  end

  assign ubtb_train_o = '{
          valid: ftq_write,
          pc: s2_q.pc,
          priv: s2_q.priv,
          asid_hash: s2_q.asid_hash,
          taken: s2_pred.taken,
          taken_slot: s2_pred.taken_slot,
          end_off: s2_pred.end_off,
          br_type: s2_pred.taken ? taken_type : BR_NONE,
          rvc: s2_pred.taken && taken_rvc,
          target: s2_pred.target,
          imli_clear: s2_pred.op.imli_clear,
          imli_inc: s2_pred.op.imli_inc
      };

  // Every block written to the FTQ trains the S1 direction table with its final directions
  assign s1_dir_wr_o = '{
          valid: ftq_write,
          idx: s2_q.dir_idx,
          tag: s2_q.dir_tag,
          dir: {s2_pred.taken && s2_pred.taken_slot, s2_pred.taken && !s2_pred.taken_slot}
      };

  // SPECULATIVE-STATE UPDATE
  // A block that S1 passes on writes its vector bits now, ahead of the block that S0 fires,
  // because the micro-BTB's view that S0 applied holds none.
  bkw_spec_t       s0_base;
  logic            vector_only;
  logic      [3:0] hist_source;  // back end, S2, S0, vector writes alone

  always_comb begin
    s0_base = spec_i;
    if (s1_fire) begin
      s0_base.imli_vec = imli_vec_apply(spec_i.imli_vec, s1_op);
    end
  end

  assign vector_only = s1_fire && !s0_fire && (s1_op.vec_en != '0);
  assign hist_source = {
    be_valid,
    !be_valid && s2_redirect_o,
    !be_valid && !s2_redirect_o && s0_fire,
    !be_valid && !s2_redirect_o && vector_only
  };

  // A back-end redirect leaves the history alone in its own cycle. The FTQ
  // registers the repair and the history applies it in the next cycle, ahead of
  // the update of that cycle.
  always_comb begin
    unique case (1'b1)
      hist_source[3]: hist_other_o = '0;
      hist_source[2]:
      hist_other_o = '{valid: 1'b1, base: s2_q.snap, leave: s2_q.leave, op: s2_op};
      hist_source[1]:
      hist_other_o = '{valid: 1'b1, base: s0_base, leave: leave_i, op: s0_pred.op};
      hist_source[0]: hist_other_o = '{valid: 1'b1, base: s0_base, leave: leave_i, op: '0};
      default: hist_other_o = '0;
    endcase
  end

  // The S1 redirect is decided late in the cycle, so its update is given to the history
  // apart and the redirect only picks it there. S1's redirect already excludes the back end
  // and S2, and it drops the block that S0 fires beside it.
  assign hist_s1_o = '{valid: s1_redirect_o, base: s1_q.snap, leave: s1_q.leave, op: s1_op};

  // The return stack forms the result of every base ahead of this select
  assign ras_upd_src_o = '{
          s2: s2_redirect_o,
          s1: s1_redirect_o,
          s0: !s2_redirect_o && !s1_redirect_o
      };

  // PC REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boot_q <= 1'b1;
      pc_q   <= '0;
    end else begin
      boot_q <= 1'b0;
      if (be_valid) begin
        pc_q <= be_redirect_i.target;
      end else if (s2_redirect_o) begin
        pc_q <= s2_pred.target;
      end else if (s1_redirect_o) begin
        pc_q <= s1_pred.target;
      end else if (s0_fire) begin
        pc_q <= s0_pred.target;
      end else begin
        pc_q <= s0_pc;
      end
    end
  end

  // STAGE VALIDS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      if (be_valid || s2_redirect_o || s1_redirect_o) begin
        s1_valid_q <= 1'b0;
      end else if (s0_fire) begin
        s1_valid_q <= 1'b1;
      end else if (s1_fire) begin
        s1_valid_q <= 1'b0;
      end

      if (be_valid || s2_redirect_o) begin
        s2_valid_q <= 1'b0;
      end else if (s1_fire) begin
        s2_valid_q <= 1'b1;
      end else if (s2_fire) begin
        s2_valid_q <= 1'b0;
      end
    end
  end

  // STAGE DATA
  // Payloads load only when their stage takes a block and need no reset.
  always_ff @(posedge clk_i) begin
    if (s0_fire) begin
      s1_q <= '{
          pc: s0_pc,
          priv: ctx_priv_q,
          asid_hash: s0_asid_hash,
          read: !tables_swept,
          bim_read: bim_rd_o.valid,
          sc_read: s0_sc_read,
          oh: group_closed(sweep_i, GRP_SC) ? '0 : imli_oh_i,
          ind_read: s0_ind_read,
          pred: s0_pred,
          ubtb_type: s0_hit ? ubtb_resp_i.br_type : BR_NONE,
          dir_idx: s1_dir_rd_o.idx,
          dir_tag: s1_dir_rd_o.tag,
          dir_table: s1_dir_resp_i,
          snap: s0_base,
          leave: leave_i
      };
    end
    if (s1_fire) begin
      s2_q <= '{
          pc: s1_q.pc,
          priv: s1_q.priv,
          asid_hash: s1_q.asid_hash,
          pred: s1_pred,
          slot: s1_slot,
          target: s1_target,
          cut: s1_cut,
          bim_dir: s1_bim_dir,
          dir_idx: s1_q.dir_idx,
          dir_tag: s1_q.dir_tag,
          btb_meta: s1_btb_meta,
          bim_row: s1_bim_row,
          tage_read: s1_needs_tage,
          ind_meta: s1_ind_meta,
          sc_read: s1_q.sc_read,
          sc_used: sc_s1_o.used,
          oh_j: s1_oh_j,
          oh_j1: s1_oh_j1,
          sc_opts: sc_opts_i,
          snap: s1_q.snap,
          leave: s1_q.leave
      };
    end
  end

  assign s2_tage_o = s2_valid_q && s2_q.tage_read;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ftq_write_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ftq_wr_o.valid |-> alloc_ready_i);

  a_be_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) be_valid |=> s0_blk_o.pc == $past(
      be_redirect_i.target
  ));

  a_hist_source_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hist_source));

  a_s1_fire_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_fire |-> s1_valid_q);

  a_s2_write_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ftq_wr_o.valid |-> s2_valid_q);

  a_early_read_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_rd_o.valid |-> s0_fire);

  a_s1_dir_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_dir_wr_o.valid |-> ftq_wr_o.valid && !(&s1_dir_wr_o.dir));

  a_late_read_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_rd_o.valid |-> s1_fire);

  a_late_read_not_forced :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_rd_o.valid |-> !stall_late_i);

  a_tage_idle_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_i.active[GRP_TAGE] |-> !tage_req_o.valid && !late_rd_o.valid);

  a_tage_meta_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && s2_q.tage_read && !sweep_i.active[GRP_TAGE] |-> tage_meta_i.read);

  a_s1_redirect_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_redirect_o |-> s1_fire);

  a_s1_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && !s1_fire && !be_valid && !s2_redirect_o |=> s1_valid_q && $stable(
      s1_q
  ));

  a_s2_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_valid_q && !s2_fire && !be_valid |=> s2_valid_q && $stable(
      s2_q
  ));

  a_ind_read_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ind_rd_o.valid |-> early_rd_o.valid && !group_closed(
      sweep_i, GRP_IND
  ));

  a_ind_slot_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(s1_ind_slot));

  a_ind_idle_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_i.active[GRP_IND] |-> !ind_rd_o.valid);

  a_s1_ind_provider :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q && s1_ind_hit && !s1_base_hit |-> ind_s1_i.provider != '0);

  a_veto_same_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !boot_q && !repair_pending_q |-> veto_rd_o.idx == s1_dir_rd_o.idx &&
        veto_rd_o.tag == s1_dir_rd_o.tag);

  a_veto_cond_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ubtb_hit && !s0_hit |-> ubtb_resp_i.br_type == BR_COND &&
        veto_resp_i.hit && veto_resp_i.stable);

  a_s0_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !boot_q && !s0_fire && !be_valid && !s2_redirect_o && !s1_redirect_o |=> $stable(
      pc_q
  ));
`endif

endmodule

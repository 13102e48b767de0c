// Shared sizes, payload types and helper functions of the branch prediction unit.
package bkw_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned      va_bits;             // Sv39 virtual address
    int unsigned      block_bytes;         // fetch window
    int unsigned      ftq_entries;
    int unsigned      ubtb_entries;
    int unsigned      btb_sets;
    int unsigned      btb_ways;
    int unsigned      btb_tag_bits;
    int unsigned      btb_short_bits;      // target bits 12:1 in ways 0 and 1
    int unsigned      btb_long_bits;       // target bits 20:1 in ways 2 and 3
    int unsigned      bim_entries;
    int unsigned      bim_share;           // entries per hysteresis bit
    int unsigned      tage_tables;
    int unsigned      tage_entries;
    int unsigned      tage_ctr_bits;
    logic [7:0][15:0] tage_hist_len;       // index 0 is the shortest history
    logic [7:0][3:0]  tage_tag_bits;
    int unsigned      sc_tables;           // global-history corrector tables
    int unsigned      sc_entries;
    int unsigned      sc_bias_entries;
    int unsigned      sc_ctr_bits;
    logic [3:0][15:0] sc_hist_len;
    int unsigned      imli_bits;
    int unsigned      imli_oh_entries;
    int unsigned      imli_vec_entries;    // speculative j-1 outcomes
    int unsigned      ind_tables;
    int unsigned      ind_entries;
    int unsigned      ind_tag_bits;
    int unsigned      ind_region_entries;
    logic [3:0][15:0] ind_hist_len;
    int unsigned      ghist_bits;
    int unsigned      path_bits;
    int unsigned      ras_entries;
    int unsigned      ras_spec_entries;
    int unsigned      updq_entries;
    int unsigned      force_wait;          // cycles before a queued write takes its bank
    int unsigned      s1_dir_entries;      // S1 direction table, flops
    int unsigned      s1_dir_tag_bits;
    int unsigned      l2_sets;
    int unsigned      l2_ways;
    int unsigned      l2_banks;
    int unsigned      l2_victim_entries;   // victim queue
    int unsigned      l2_window;           // blocks read after a trigger or an L2 slot
    int unsigned      l2_refused;          // refused victim steps before a step takes its bank
  } bkw_cfg_t;

  localparam bkw_cfg_t BKW_CFG = '{
      va_bits: 39,
      block_bytes: 32,
      ftq_entries: 48,
      ubtb_entries: 32,
      btb_sets: 1024,
      btb_ways: 4,
      btb_tag_bits: 8,
      btb_short_bits: 12,
      btb_long_bits: 20,
      bim_entries: 8192,
      bim_share: 4,
      tage_tables: 8,
      tage_entries: 2048,
      tage_ctr_bits: 3,
      tage_hist_len: {16'd640, 16'd310, 16'd150, 16'd73, 16'd35, 16'd17, 16'd8, 16'd4},
      tage_tag_bits: {4'd10, 4'd10, 4'd9, 4'd9, 4'd8, 4'd8, 4'd7, 4'd7},
      sc_tables: 4,
      sc_entries: 256,
      sc_bias_entries: 512,
      sc_ctr_bits: 5,
      sc_hist_len: {16'd48, 16'd24, 16'd12, 16'd6},
      imli_bits: 8,
      imli_oh_entries: 256,
      imli_vec_entries: 16,
      ind_tables: 4,
      ind_entries: 64,
      ind_tag_bits: 9,
      ind_region_entries: 16,
      ind_hist_len: {16'd64, 16'd32, 16'd16, 16'd8},
      ghist_bits: 1024,
      path_bits: 32,
      ras_entries: 32,
      ras_spec_entries: 64,
      updq_entries: 16,
      force_wait: 8,
      s1_dir_entries: 1024,
      s1_dir_tag_bits: 8,
      l2_sets: 1024,
      l2_ways: 4,
      l2_banks: 4,
      l2_victim_entries: 8,
      l2_window: 64,
      l2_refused: 2
  };

  // DERIVED WIDTHS
  localparam int unsigned VaW = BKW_CFG.va_bits;
  localparam int unsigned HalfW = 1;
  localparam int unsigned OffW = $clog2(BKW_CFG.block_bytes / 2);
  localparam int unsigned WinLsb = OffW + HalfW;
  localparam int unsigned FtqIdxW = $clog2(BKW_CFG.ftq_entries);
  localparam int unsigned UbtbIdxW = $clog2(BKW_CFG.ubtb_entries);
  localparam int unsigned UbtbCtrW = 2;  // direction counter of a micro-BTB entry
  localparam int unsigned S1DirIdxW = $clog2(BKW_CFG.s1_dir_entries);
  localparam int unsigned S1DirTagW = BKW_CFG.s1_dir_tag_bits;
  localparam int unsigned BtbSetW = $clog2(BKW_CFG.btb_sets);
  localparam int unsigned BtbRowW = BtbSetW - 1;
  localparam int unsigned BtbWayW = $clog2(BKW_CFG.btb_ways);
  localparam int unsigned BtbTagW = BKW_CFG.btb_tag_bits;
  localparam int unsigned BtbShortW = BKW_CFG.btb_short_bits;
  localparam int unsigned BtbLongW = BKW_CFG.btb_long_bits;
  localparam int unsigned BimLanes = (BKW_CFG.block_bytes / 2) / BKW_CFG.bim_share;
  localparam int unsigned BimLaneW = BKW_CFG.bim_share + 1;
  localparam int unsigned BimRows = BKW_CFG.bim_entries / (BKW_CFG.block_bytes / 2);
  localparam int unsigned BimIdxW = $clog2(BimRows);
  localparam int unsigned BimRowW = BimIdxW - 1;
  localparam int unsigned TageRows = BKW_CFG.tage_entries / 2;
  localparam int unsigned TageIdxW = $clog2(TageRows);
  localparam int unsigned TageRowW = TageIdxW - 1;
  localparam int unsigned TageTagMaxW = 10;
  localparam int unsigned TageCtrW = BKW_CFG.tage_ctr_bits;
  localparam int unsigned TageProvW = $clog2(BKW_CFG.tage_tables + 1);
  localparam int unsigned ScIdxW = $clog2(BKW_CFG.sc_entries);
  localparam int unsigned ScCtrW = BKW_CFG.sc_ctr_bits;
  localparam int unsigned ScRowW = ScIdxW - 1;  // entries of a lane in a global, SIC or OH table
  localparam int unsigned ScBiasIdxW = $clog2(
      BKW_CFG.sc_bias_entries / 2
  );  // bias entries of a lane
  localparam int unsigned NumScTables = BKW_CFG.sc_tables + 3;  // bias, global, IMLI-SIC, IMLI-OH
  localparam int unsigned ScSumW = 10;
  localparam int unsigned ScThrW = 5;
  localparam int unsigned ScThrCtrW = 6;
  localparam int unsigned ImliW = BKW_CFG.imli_bits;
  localparam int unsigned ImliOhIdxW = $clog2(BKW_CFG.imli_oh_entries);
  localparam int unsigned ImliVecW = BKW_CFG.imli_vec_entries;
  localparam int unsigned ImliVecIdxW = $clog2(ImliVecW);
  localparam int unsigned OhPositions = 8;  // instruction pairs of a window, off[3:1]
  localparam int unsigned IndIdxW = $clog2(BKW_CFG.ind_entries);
  localparam int unsigned IndTagW = BKW_CFG.ind_tag_bits;
  localparam int unsigned IndRegionW = $clog2(BKW_CFG.ind_region_entries);
  localparam int unsigned IndProvW = $clog2(BKW_CFG.ind_tables + 1);
  localparam int unsigned IndTgtW = BKW_CFG.btb_long_bits;  // target bits 20:1
  localparam int unsigned IndRegionValW = VaW - IndTgtW - 1;  // target bits 38:21
  localparam int unsigned IndCtrW = 2;
  localparam int unsigned GhistPtrW = $clog2(BKW_CFG.ghist_bits);
  localparam int unsigned PathW = BKW_CFG.path_bits;
  localparam int unsigned RasIdxW = $clog2(BKW_CFG.ras_entries);
  localparam int unsigned RasSpecIdxW = $clog2(BKW_CFG.ras_spec_entries);
  localparam int unsigned UpdqIdxW = $clog2(BKW_CFG.updq_entries);
  localparam int unsigned AsidW = 16;
  localparam int unsigned AsidHashW = 4;
  localparam int unsigned PrivW = 2;
  localparam int unsigned NumFolds = BKW_CFG.tage_tables + BKW_CFG.ind_tables + BKW_CFG.sc_tables;
  localparam int unsigned SweepRowW = 9;
  localparam int unsigned WindowW = VaW - WinLsb;
  localparam int unsigned L2SetW = $clog2(BKW_CFG.l2_sets);
  localparam int unsigned L2BankW = $clog2(BKW_CFG.l2_banks);
  localparam int unsigned L2RowW = L2SetW - L2BankW;
  localparam int unsigned L2WayW = $clog2(BKW_CFG.l2_ways);
  localparam int unsigned L2WindowW = $clog2(BKW_CFG.l2_window + 1);

  // SCALAR TYPES
  typedef logic [VaW-1:0] vaddr_t;
  typedef logic [OffW-1:0] off_t;
  typedef logic [FtqIdxW-1:0] ftq_idx_t;
  typedef logic [FtqIdxW:0] ftq_ptr_t;  // index plus wrap bit
  typedef logic [GhistPtrW-1:0] ghist_ptr_t;
  typedef logic [PathW-1:0] path_t;
  typedef logic [ImliW-1:0] imli_t;
  typedef logic [ImliVecW-1:0] imli_vec_t;
  typedef logic signed [ScSumW-1:0] sc_sum_t;
  typedef logic [ScThrW-1:0] sc_thr_t;
  typedef logic [PrivW-1:0] priv_t;
  typedef logic [AsidW-1:0] asid_t;
  typedef logic [AsidHashW-1:0] asid_hash_t;
  typedef logic [WindowW-1:0] window_t;  // pc[38:5]

  typedef enum logic [2:0] {
    BR_NONE    = 3'd0,  // not a branch, or an invalid BTB way
    BR_COND    = 3'd1,
    BR_JUMP    = 3'd2,  // direct jump without link
    BR_CALL    = 3'd3,  // direct call
    BR_RET     = 3'd4,
    BR_IND     = 3'd5,  // indirect jump without link
    BR_INDCALL = 3'd6
  } br_type_e;

  typedef enum logic [1:0] {
    SLOT_NONE = 2'd0,
    SLOT_0    = 2'd1,
    SLOT_1    = 2'd2
  } taken_slot_e;

  typedef enum logic [1:0] {
    MAINT_FLUSH_ALL  = 2'd0,
    MAINT_FLUSH_ASID = 2'd1,
    MAINT_FENCE_I    = 2'd2
  } maint_op_e;

  // Table groups for clock enables, sweeps and the update engine
  typedef enum logic [2:0] {
    GRP_BTB  = 3'd0,  // micro-BTB and main BTB
    GRP_BIM  = 3'd1,
    GRP_TAGE = 3'd2,
    GRP_SC   = 3'd3,  // corrector and IMLI-OH
    GRP_IND  = 3'd4,
    GRP_RAS  = 3'd5,
    GRP_L2   = 3'd6   // L2 BTB and its victim queue
  } table_grp_e;
  localparam int unsigned NumGroups = 7;

  // PORT PAYLOADS
  typedef struct packed {
    vaddr_t      start_pc;
    off_t        end_off;     // halfword of the last instruction start in the block
    taken_slot_e taken_slot;
    vaddr_t      target;      // start of the next block
    ftq_idx_t    ftq_idx;
  } bkw_fetch_t;

  typedef struct packed {
    ftq_idx_t ftq_idx;
    off_t     off;         // halfword of the instruction in its block
    br_type_e br_type;
    logic     rvc;
    logic     taken;
    vaddr_t   target;      // next PC after the instruction
    logic     mispredict;
  } bkw_resolve_t;

  typedef struct packed {ftq_idx_t ftq_idx;} bkw_commit_t;

  typedef struct packed {
    maint_op_e op;
    asid_t     asid;
  } bkw_maint_req_t;

  typedef struct packed {
    vaddr_t boot_addr;
    priv_t  priv;
    asid_t  asid;
  } bkw_ctx_t;

  // PREDICTION TYPES
  typedef struct packed {
    logic               valid;
    off_t               off;
    br_type_e           br_type;
    logic               rvc;
    logic [BtbWayW-1:0] way;
    vaddr_t             target;   // rebuilt full target
  } bkw_slot_t;

  typedef struct packed {
    logic [BKW_CFG.btb_ways-1:0] way_valid;
    logic [BKW_CFG.btb_ways-1:0] way_hit;  // tag and context match this block
    logic [BKW_CFG.btb_ways-1:0][OffW-1:0] way_off;
    logic l2_read;  // the block read the L2 beside the main BTB
    logic [1:0] slot_l2;  // the slot came from an L2 way, no main way holds it
    logic swept;  // a sweep of the BTB group voided the block's read, so it trains no BTB write
  } bkw_btb_meta_t;

  typedef logic [BimLanes-1:0][BimLaneW-1:0] bkw_bim_row_t;  // per lane {hyst, pred[3:0]}

  typedef struct packed {
    vaddr_t          start_pc;
    off_t            end_off;
    logic            taken;
    logic            taken_slot;  // 0 or 1 when taken
    vaddr_t          target;
    logic            cut;         // block ends at slot 1 because a third branch follows
    bkw_slot_t [1:0] slot;
    priv_t           priv;
    asid_hash_t      asid_hash;
  } bkw_block_t;

  // Per-slot TAGE metadata, filled once the tagged tables exist
  typedef struct packed {
    logic [TageProvW-1:0]           provider;      // 0 is the bimodal base
    logic [TageProvW-1:0]           alt;
    logic [TageCtrW-1:0]            provider_ctr;
    logic [TageCtrW-1:0]            alt_ctr;
    logic [BKW_CFG.tage_tables-1:0] useful;
    logic [BKW_CFG.tage_tables-1:0] hit;
    logic                           alt_used;
    logic                           tage_taken;
  } bkw_tage_slot_meta_t;

  typedef struct packed {
    logic                                            read;   // the tagged tables were read
    logic [BKW_CFG.tage_tables-1:0][TageIdxW-1:0]    index;
    logic [BKW_CFG.tage_tables-1:0][TageTagMaxW-1:0] tag;
    bkw_tage_slot_meta_t [1:0]                       slot;
  } bkw_tage_meta_t;

  // Per-slot corrector metadata. A slot is used when it is a conditional slot of a block that
  // read both the corrector and the tagged tables.
  typedef struct packed {
    logic       used;
    logic [1:0] lane;   // bias lane, {TAGE taken, TAGE confident}
    sc_sum_t    sum;    // sum with that bias lane
    logic       above;  // |sum| at or above the threshold
    logic       oh_j;   // IMLI-OH outcomes at j and j-1, kept for every valid slot
    logic       oh_j1;
  } bkw_sc_slot_meta_t;

  typedef struct packed {
    logic                    read;  // the corrector tables were read for this block
    bkw_sc_slot_meta_t [1:0] slot;
  } bkw_sc_meta_t;

  // Indirect prediction of a block, kept for the testbench. Training looks the tables up again.
  typedef struct packed {
    logic                base_read;    // the base table was read for this block
    logic                base_hit;     // valid with the block's privilege
    logic                tagged_read;  // the tagged tables were read for this block
    logic [IndProvW-1:0] provider;     // longest tagged hit, 0 for none
  } bkw_ind_meta_t;

  typedef struct packed {
    bkw_btb_meta_t  btb;
    bkw_bim_row_t   bim;
    bkw_tage_meta_t tage;
    bkw_sc_meta_t   sc;
    bkw_ind_meta_t  ind;
  } bkw_meta_t;

  // SPECULATIVE STATE
  typedef struct packed {
    logic [BKW_CFG.tage_tables-1:0][TageIdxW-1:0]    tage_idx;
    logic [BKW_CFG.tage_tables-1:0][TageTagMaxW-1:0] tage_tag0;
    logic [BKW_CFG.tage_tables-1:0][TageTagMaxW-1:0] tage_tag1;
    logic [BKW_CFG.ind_tables-1:0][IndIdxW-1:0]      ind_idx;
    logic [BKW_CFG.ind_tables-1:0][IndTagW-1:0]      ind_tag0;
    logic [BKW_CFG.ind_tables-1:0][IndTagW-1:0]      ind_tag1;
    logic [BKW_CFG.sc_tables-1:0][ScIdxW-1:0]        sc_idx;
  } bkw_folds_t;

  typedef logic [NumFolds-1:0][1:0] bkw_leave_t;  // bits leaving each history length

  typedef struct packed {
    logic [RasSpecIdxW-1:0] top;
    logic [RasSpecIdxW-1:0] wr;
    logic [RasSpecIdxW-1:0] depth;
  } bkw_ras_ckpt_t;

  typedef struct packed {
    ghist_ptr_t    ptr;
    path_t         path;
    bkw_folds_t    folds;
    imli_t         imli;
    imli_vec_t     imli_vec;  // IMLI-OH outcome at j-1, by slot_pc[5:2]
    bkw_ras_ckpt_t ras;
  } bkw_spec_t;

  // Effect of one block on the speculative state
  typedef struct packed {
    logic                        valid;
    logic                        taken;
    vaddr_t                      br_pc;
    vaddr_t                      target;
    logic                        call;
    logic                        ret;
    vaddr_t                      ret_addr;
    logic                        imli_clear;
    logic                        imli_inc;
    logic [1:0]                  vec_en;      // j-1 vector writes in slot order, the later wins
    logic [1:0][ImliVecIdxW-1:0] vec_idx;
    logic [1:0]                  vec_bit;
  } bkw_spec_op_t;

  // FTQ ENTRY
  typedef struct packed {
    logic   valid;
    logic   taken;
    vaddr_t target;
  } bkw_slot_outcome_t;

  typedef struct packed {
    logic     valid;
    off_t     off;
    br_type_e br_type;
    logic     rvc;
    logic     taken;
    vaddr_t   target;
  } bkw_extra_outcome_t;

  typedef struct packed {
    logic                    trap;        // truncated by a non-branch redirect
    logic                    truncated;   // end moved by a mispredict resolve
    logic [1:0]              mispredict;  // per slot
    bkw_slot_outcome_t [1:0] slot;
    bkw_extra_outcome_t      extra;       // branch unknown to the BTB
  } bkw_outcome_t;

  typedef struct packed {
    bkw_block_t   block;    // prediction, end and target corrected by resolves
    bkw_meta_t    meta;
    bkw_spec_t    ckpt;     // state before the block's own insertion
    bkw_leave_t   leave;    // bits leaving at the block's insertion
    bkw_outcome_t outcome;
  } bkw_ftq_entry_t;

  // Final taken branch of an entry. Its offset is the end offset of the entry.
  typedef struct packed {
    logic               found;     // not trapped and taken at the end offset
    logic               extra;     // the extra outcome, which wins over a slot
    logic [1:0]         slot_hit;  // slots at the end offset with a taken outcome
    logic               slot;      // the later of the hit slots
    br_type_e           br_type;
    logic               rvc;
    logic [BtbWayW-1:0] way;       // zero unless a slot is used
    vaddr_t             target;    // recorded target
  } bkw_final_branch_t;

  // TABLE WRITES
  typedef struct packed {
    logic [BtbTagW-1:0]  tag;
    priv_t               priv;
    asid_hash_t          asid_hash;
    off_t                off;
    br_type_e            br_type;
    logic                rvc;
    logic [BtbLongW-1:0] target;     // ways 0 and 1 keep the low BtbShortW bits
  } bkw_btb_entry_t;

  // One row write of the main BTB, with a lane per way
  typedef struct packed {
    logic                                  valid;    // some way is written
    logic [BtbSetW-1:0]                    set;      // bank is set[0]
    logic [BKW_CFG.btb_ways-1:0]           way_en;
    logic [BKW_CFG.btb_ways-1:0]           replace;  // the way held another valid branch
    logic [BKW_CFG.btb_ways-1:0]           move;     // the way takes an L2 slot of the entry
    bkw_btb_entry_t [BKW_CFG.btb_ways-1:0] entry;
  } bkw_btb_wr_t;

  // Victims that the rule stage finds in older queued records, by way
  typedef struct packed {
    logic [BKW_CFG.btb_ways-1:0]           known;
    bkw_btb_entry_t [BKW_CFG.btb_ways-1:0] entry;
  } bkw_btb_vic_fwd_t;

  // A main-BTB row as read in the last cycle, short targets zero-extended
  typedef struct packed {
    logic                                  valid;
    logic [BtbSetW-1:0]                    set;
    bkw_btb_entry_t [BKW_CFG.btb_ways-1:0] entry;
  } bkw_btb_row_t;

  // L2 BTB
  typedef struct packed {
    logic [BtbTagW-1:0]  tag;
    priv_t               priv;
    asid_hash_t          asid_hash;
    off_t                off;
    br_type_e            br_type;
    logic                rvc;
    logic                long_form;  // target holds target[20:1], else target[12:1]
    logic [BtbLongW-1:0] target;
  } bkw_l2_entry_t;

  // Victim read of one main-BTB row on the side port, data in the next cycle
  typedef struct packed {
    logic               valid;
    logic [BtbSetW-1:0] set;
  } bkw_vic_rd_t;

  // Victims of one landing BTB write, by main-BTB way
  typedef struct packed {
    logic [BKW_CFG.btb_ways-1:0]          valid;
    logic [BtbSetW-1:0]                   set;    // main-BTB set, the tag is in the entry
    bkw_l2_entry_t [BKW_CFG.btb_ways-1:0] entry;
  } bkw_l2_victim_t;

  typedef struct packed {
    logic               valid;
    logic [L2SetW-1:0]  set;
    logic [L2WayW-1:0]  way;
    bkw_l2_entry_t      entry;
  } bkw_l2_wr_t;

  // L2 read beside the main BTB for the block that S0 fires
  typedef struct packed {
    logic              valid;
    logic              yield;  // the block goes without the read, a victim step takes the bank
    logic [L2SetW-1:0] set;
  } bkw_l2_rd_t;

  // L2 ways read in the last cycle, for S1
  typedef struct packed {
    logic                                valid;
    bkw_l2_entry_t [BKW_CFG.l2_ways-1:0] entry;
  } bkw_l2_resp_t;

  typedef struct packed {
    logic                valid;
    logic [BimIdxW-1:0]  row;      // bank is row[0]
    logic [BimLanes-1:0] lane_en;
    bkw_bim_row_t        data;
  } bkw_bim_wr_t;

  typedef struct packed {
    logic [TageCtrW-1:0]    ctr;
    logic                   useful;
    logic [TageTagMaxW-1:0] tag;
  } bkw_tage_entry_t;

  typedef struct packed {
    logic                  valid;
    logic [TageIdxW-1:0]   row;      // bank is row[0]
    logic [3:0]            lane_en;  // slot 0 low, slot 0 high, slot 1 low, slot 1 high
    bkw_tage_entry_t [1:0] data;
  } bkw_tage_wr_t;

  // Corrector write of one slot lane of one table. Global, IMLI-SIC and IMLI-OH lanes use the
  // low ScRowW bits of idx.
  typedef struct packed {
    logic                  en;
    logic [ScBiasIdxW-1:0] idx;
    logic [ScCtrW-1:0]     ctr;
  } bkw_sc_lane_wr_t;

  // Table 0 bias, 1 to 4 global, 5 IMLI-SIC, 6 IMLI-OH, each with a lane per slot
  typedef bkw_sc_lane_wr_t [NumScTables-1:0][1:0] bkw_sc_wr_t;

  // IMLI outcome history writes of the trained conditional slots, in slot order
  typedef struct packed {
    logic [1:0]                 en;
    logic [1:0][ImliOhIdxW-1:0] idx;
    logic [1:0]                 taken;
  } bkw_imli_wr_t;

  // Indirect base and tagged entries
  typedef struct packed {
    logic                  valid;
    priv_t                 priv;
    logic [IndTgtW-1:0]    target;
    logic [IndRegionW-1:0] region;
  } bkw_ind_base_t;

  typedef struct packed {
    logic                  valid;
    logic [IndTagW-1:0]    tag;
    logic [IndTgtW-1:0]    target;
    logic [IndRegionW-1:0] region;
    logic [IndCtrW-1:0]    ctr;
    logic                  useful;
  } bkw_ind_entry_t;

  // Rule-stage writes of the indirect tables, index 0 of tagged for table 1
  typedef struct packed {
    logic                                       base_en;
    logic [IndIdxW-1:0]                         base_idx;
    bkw_ind_base_t                              base;
    logic [BKW_CFG.ind_tables-1:0]              tagged_en;
    logic [BKW_CFG.ind_tables-1:0][IndIdxW-1:0] tagged_idx;
    bkw_ind_entry_t [BKW_CFG.ind_tables-1:0]    tagged_entry;
    logic                                       region_en;
    logic [IndRegionW-1:0]                      region_idx;
    logic [IndRegionValW-1:0]                   region;
  } bkw_ind_wr_t;

  // Read of the indirect base and tagged tables by the block in S0
  typedef struct packed {
    logic       valid;      // S0 fires a block and reads the indirect tables
    vaddr_t     pc;
    priv_t      priv;
    asid_hash_t asid_hash;
    bkw_folds_t folds;
    path_t      path;
  } bkw_ind_req_t;

  // Target of an indirect lookup
  typedef struct packed {
    logic                hit;
    logic [IndProvW-1:0] provider;  // 0 for the base table
    vaddr_t              target;
  } bkw_ind_resp_t;

  // Return-stack training of the entry in the rule stage
  typedef struct packed {
    logic                   valid;   // an entry passes the rule stage
    logic [RasSpecIdxW-1:0] oldest;  // first live speculative entry from the next cycle
    logic                   write;   // the entry ends in a taken call
    logic [RasIdxW-1:0]     idx;
    vaddr_t                 addr;
  } bkw_ras_train_t;

  // Which bank of a table a pipeline stage reads this cycle
  typedef struct packed {
    logic valid;
    logic bank;
  } bkw_bank_use_t;

  typedef struct packed {
    logic       valid;
    vaddr_t     pc;
    priv_t      priv;
    asid_hash_t asid_hash;
  } bkw_rd_req_t;

  // Late-table request of the block in S1
  typedef struct packed {
    logic       valid;  // S1 holds a block that reads the tagged tables
    vaddr_t     pc;
    bkw_folds_t folds;
    path_t      path;
  } bkw_tage_req_t;

  typedef logic signed [3:0] tage_use_alt_t;

  // Early read of the corrector tables, with the state at the start of the block
  typedef struct packed {
    logic                                     valid;
    vaddr_t                                   pc;
    imli_t                                    imli;
    logic [BKW_CFG.sc_tables-1:0][ScIdxW-1:0] fold;
  } bkw_sc_rd_t;

  // S1 block as the corrector needs it, per slot
  typedef struct packed {
    logic [1:0] used;
    logic [1:0] oh_j;
    logic [1:0] oh_j1;
  } bkw_sc_s1_t;

  // Corrector result of one slot for each bias lane {TAGE taken, TAGE confident}
  typedef struct packed {
    sc_sum_t [3:0] sum;
    logic    [3:0] above;
  } bkw_sc_opts_t;

  typedef struct packed {
    logic           valid;
    ftq_idx_t       idx;
    bkw_ftq_entry_t entry;
  } bkw_ftq_wr_t;

  // UNIT INTERFACES
  typedef struct packed {
    logic     hit;
    logic     taken_slot;
    off_t     end_off;
    br_type_e br_type;
    logic     rvc;
    vaddr_t   target;
    logic     imli_clear;  // also for a matching entry that predicts not taken
    logic     imli_inc;
  } bkw_ubtb_resp_t;

  typedef struct packed {
    logic       valid;
    vaddr_t     pc;
    priv_t      priv;
    asid_hash_t asid_hash;
    logic       taken;
    logic       taken_slot;
    off_t       end_off;
    br_type_e   br_type;
    logic       rvc;
    vaddr_t     target;
    logic       imli_clear;
    logic       imli_inc;
  } bkw_ubtb_train_t;

  // S1 direction table: read when S0 fires, trained by every block that S2 writes
  typedef struct packed {
    logic                 valid;
    logic [S1DirIdxW-1:0] idx;
    logic [S1DirTagW-1:0] tag;
  } bkw_s1_dir_rd_t;

  typedef struct packed {
    logic       hit;
    logic [1:0] dir;     // final directions of slots 0 and 1
    logic       stable;  // the last two writes gave the same directions
  } bkw_s1_dir_resp_t;

  typedef struct packed {
    logic                 valid;
    logic [S1DirIdxW-1:0] idx;
    logic [S1DirTagW-1:0] tag;
    logic [1:0]           dir;
  } bkw_s1_dir_wr_t;

  typedef struct packed {
    logic            valid;  // the last read was a real table read
    bkw_slot_t [1:0] slot;
    logic            cut;
    bkw_btb_meta_t   meta;
  } bkw_btb_resp_t;

  typedef struct packed {
    logic         valid;
    vaddr_t       target;  // restart address
    bkw_spec_t    ckpt;
    bkw_leave_t   leave;
    bkw_spec_op_t op;
  } bkw_redirect_t;

  typedef struct packed {
    logic         valid;
    bkw_spec_t    base;
    bkw_leave_t   leave;
    bkw_spec_op_t op;
  } bkw_hist_upd_t;

  // Stage whose state is the base of the update, one-hot
  typedef struct packed {
    logic s2;
    logic s1;
    logic s0;  // also for the vector writes alone
  } bkw_upd_src_t;

  typedef struct packed {
    logic [NumGroups-1:0] active;     // rows are written to their initial state
    logic [NumGroups-1:0] off;        // parked for reduced mode, neither read nor written
    logic [NumGroups-1:0] drop;       // the entry offered for training writes nothing here
    logic                 asid_only;  // the BTB group keeps entries of other ASID hashes
    asid_hash_t           asid_hash;
    logic [SweepRowW-1:0] row;
  } bkw_sweep_t;

  // HELPERS
  // FTQ entries from pointer b up to but excluding pointer a, for a queue of depth entries
  function automatic logic [FtqIdxW:0] ftq_ptr_dist(ftq_ptr_t a, ftq_ptr_t b, int unsigned depth);
    logic [FtqIdxW:0] diff;
    diff = {1'b0, a[FtqIdxW-1:0]} - {1'b0, b[FtqIdxW-1:0]};
    if (a[FtqIdxW] != b[FtqIdxW]) begin
      diff = diff + (FtqIdxW + 1)'(depth);
    end
    return diff;
  endfunction

  // A group that is swept or parked gives no prediction and takes no write
  function automatic logic group_closed(bkw_sweep_t sweep, table_grp_e grp);
    return sweep.active[grp] || sweep.off[grp];
  endfunction

  function automatic asid_hash_t asid_hash(asid_t asid);
    return asid[3:0] ^ asid[7:4] ^ asid[11:8] ^ asid[15:12];
  endfunction

  function automatic vaddr_t window_base(vaddr_t pc);
    return {pc[VaW-1:WinLsb], {WinLsb{1'b0}}};
  endfunction

  function automatic vaddr_t next_window(vaddr_t pc);
    return {pc[VaW-1:WinLsb] + 1'b1, {WinLsb{1'b0}}};
  endfunction

  function automatic vaddr_t slot_pc(vaddr_t start_pc, off_t off);
    return {start_pc[VaW-1:WinLsb], off, 1'b0};
  endfunction

  function automatic vaddr_t after_insn(vaddr_t pc, logic rvc);
    return pc + (rvc ? VaW'(2) : VaW'(4));
  endfunction

  // Two global-history bits per taken branch
  function automatic logic [1:0] ghist_bits(vaddr_t br_pc, vaddr_t target);
    return {
      br_pc[2] ^ br_pc[4] ^ br_pc[6] ^ target[3] ^ target[5],
      br_pc[1] ^ br_pc[3] ^ br_pc[5] ^ target[2] ^ target[4]
    };
  endfunction

  function automatic path_t path_next(path_t path, vaddr_t br_pc);
    return {path[PathW-3:0], br_pc[2:1] ^ br_pc[4:3]};
  endfunction

  // TABLE HASHES
  function automatic logic [BtbSetW-1:0] btb_set(vaddr_t pc);
    return pc[14:5] ^ pc[24:15];
  endfunction

  // The tag folds in the bits that the set folds away, so that set and tag together name one
  // window of any aligned 8 MiB region
  function automatic logic [BtbTagW-1:0] btb_tag(vaddr_t pc);
    return pc[22:15] ^ pc[32:25] ^ {2'b00, pc[38:33]};
  endfunction

  function automatic vaddr_t window_pc(window_t window);
    return {window, {WinLsb{1'b0}}};
  endfunction

  // L2 set of a main-BTB set and tag. The tag goes in twice, the second copy rotated, so its low
  // bits reach the upper set bits and the bank, and the set can still be recovered.
  function automatic logic [L2SetW-1:0] l2_set(logic [BtbSetW-1:0] set, logic [BtbTagW-1:0] tag);
    return set ^ {tag, 2'b00} ^ {tag[1:0], 2'b00, tag[7:2]};
  endfunction

  // L2 way that a victim replaces in a full set
  function automatic logic [L2WayW-1:0] l2_victim_way(off_t off);
    return off[1:0] ^ off[3:2];
  endfunction

  // Full target from a k-bit target field and the branch address
  function automatic vaddr_t field_target(vaddr_t br_pc, logic [BtbLongW-1:0] field,
                                            logic long_form);
    vaddr_t result;
    if (long_form) begin
      logic [BtbLongW-1:0] disp;
      disp = field - br_pc[BtbLongW:HalfW];
      result = br_pc + {{(VaW - BtbLongW - 1) {disp[BtbLongW-1]}}, disp, 1'b0};
    end else begin
      logic [BtbShortW-1:0] disp;
      disp = field[BtbShortW-1:0] - br_pc[BtbShortW:HalfW];
      result = br_pc + {{(VaW - BtbShortW - 1) {disp[BtbShortW-1]}}, disp, 1'b0};
    end
    return result;
  endfunction

  // Same result as field_target with no full-width adder after the RAM. The upper bits are the
  // branch's own, plus or minus one, picked by the borrow and the sign of the field minus the
  // low bits of the branch.
  function automatic vaddr_t rebuild_target(window_t window, off_t off, logic [BtbLongW-1:0] field,
                                            logic long_form);
    logic   [VaW-BtbShortW-HalfW-1:0] short_up;
    logic   [VaW-BtbShortW-HalfW-1:0] short_up_inc;
    logic   [VaW-BtbShortW-HalfW-1:0] short_up_dec;
    logic   [ VaW-BtbLongW-HalfW-1:0] long_up;
    logic   [ VaW-BtbLongW-HalfW-1:0] long_up_inc;
    logic   [ VaW-BtbLongW-HalfW-1:0] long_up_dec;
    logic   [           BtbLongW-1:0] branch_low;
    logic   [            BtbShortW:0] short_diff;
    logic   [             BtbLongW:0] long_diff;
    logic   [                    1:0] carry;  // {backward, below}
    vaddr_t                           result;

    short_up = window[WindowW-1:BtbShortW+HalfW-WinLsb];
    short_up_inc = short_up + 1'b1;
    short_up_dec = short_up - 1'b1;
    long_up = window[WindowW-1:BtbLongW+HalfW-WinLsb];
    long_up_inc = long_up + 1'b1;
    long_up_dec = long_up - 1'b1;

    branch_low = {window[BtbLongW-WinLsb:0], off};
    short_diff = {1'b0, field[BtbShortW-1:0]} - {1'b0, branch_low[BtbShortW-1:0]};
    long_diff = {1'b0, field} - {1'b0, branch_low};

    carry = long_form ? {long_diff[BtbLongW-1], long_diff[BtbLongW]} :
        {short_diff[BtbShortW-1], short_diff[BtbShortW]};

    if (long_form) begin
      unique case (carry)
        2'b01:   result = {long_up_inc, field, 1'b0};
        2'b10:   result = {long_up_dec, field, 1'b0};
        default: result = {long_up, field, 1'b0};
      endcase
    end else begin
      unique case (carry)
        2'b01:   result = {short_up_inc, field[BtbShortW-1:0], 1'b0};
        2'b10:   result = {short_up_dec, field[BtbShortW-1:0], 1'b0};
        default: result = {short_up, field[BtbShortW-1:0], 1'b0};
      endcase
    end
    return result;
  endfunction

  function automatic logic [BimIdxW-1:0] bim_row(vaddr_t pc);
    return pc[13:5] ^ pc[22:14];
  endfunction

  localparam logic [BimLaneW-1:0] BimLaneInit = 5'b10000;

  // A branch of an entry trains when it lies at or before the end offset, or before the
  // trap offset of an entry truncated by a trap
  function automatic logic trained_off(off_t off, off_t end_off, logic trap);
    return trap ? (off < end_off) : (off <= end_off);
  endfunction

  // The slot is found by the end offset rather than by taken_slot, because a truncation at
  // slot 0 moves the end of the block but may leave taken_slot as predicted. When neither a
  // slot nor the extra outcome is hit, the fields hold those of the extra outcome.
  function automatic bkw_final_branch_t find_final_branch(bkw_block_t block, bkw_outcome_t outcome);
    bkw_final_branch_t result;
    result.extra = outcome.extra.valid && outcome.extra.taken &&
                   (outcome.extra.off == block.end_off);
    for (int s = 0; s < 2; s++) begin
      result.slot_hit[s] = block.slot[s].valid && (block.slot[s].off == block.end_off) &&
                           outcome.slot[s].valid && outcome.slot[s].taken;
    end
    result.found = !outcome.trap && block.taken && (result.extra || (result.slot_hit != 2'b00));

    result.slot = 1'b0;
    result.br_type = outcome.extra.br_type;
    result.rvc = outcome.extra.rvc;
    result.way = '0;
    result.target = outcome.extra.target;
    if (!result.extra) begin
      for (int s = 0; s < 2; s++) begin
        if (result.slot_hit[s]) begin
          result.slot = 1'(s);
          result.br_type = block.slot[s].br_type;
          result.rvc = block.slot[s].rvc;
          result.way = block.slot[s].way;
          result.target = outcome.slot[s].target;
        end
      end
    end
    return result;
  endfunction

  // TAGE confidence: a tagged provider whose counter is -4, -3, 2 or 3
  function automatic logic tage_confident(logic [TageProvW-1:0] provider, logic [TageCtrW-1:0] ctr);
    return (provider != '0) && (ctr[TageCtrW-1] != ctr[TageCtrW-2]);
  endfunction

  // CORRECTOR HASHES
  function automatic logic [ScBiasIdxW-3:0] sc_bias_row(vaddr_t pc);
    return pc[10:5] ^ pc[16:11];
  endfunction

  function automatic logic [ScRowW-1:0] sc_global_row(vaddr_t pc, logic [ScIdxW-1:0] fold);
    logic [ScIdxW-1:0] index;
    index = pc[12:5] ^ fold;
    return index[ScIdxW-1:1];
  endfunction

  // The start offset spreads blocks that begin at different offsets of one window, which put
  // different branches into the same lane.
  function automatic logic [ScRowW-1:0] sc_sic_row(vaddr_t pc, imli_t imli);
    return pc[11:5] ^ {pc[4:1], 3'b000} ^ imli[ScRowW-1:0];
  endfunction

  function automatic logic [ScRowW-1:0] sc_oh_row(vaddr_t pc, logic oh_j, logic oh_j1);
    return {pc[9:5] ^ {pc[4:1], 1'b0}, oh_j, oh_j1};
  endfunction

  // IMLI outcome history index of the instruction pair at off[3:1] of a block at pc. The count
  // is rotated so that its low bits, which change with every inner iteration, miss the pair
  // bits and the pairs of one window keep apart.
  function automatic logic [ImliOhIdxW-1:0] imli_oh_index(vaddr_t pc, logic [2:0] pos, imli_t imli);
    return {pc[9:5], pos} ^ {imli[4:0], imli[7:5]};
  endfunction

  function automatic logic [ImliVecIdxW-1:0] imli_vec_index(vaddr_t pc, logic [2:0] pos);
    return {pc[5], pos};
  endfunction

  // j-1 vector after the writes of one operation
  function automatic imli_vec_t imli_vec_apply(imli_vec_t vec, bkw_spec_op_t op);
    imli_vec_t result;
    result = vec;
    for (int unsigned w = 0; w < 2; w++) begin
      if (op.vec_en[w]) begin
        result[op.vec_idx[w]] = op.vec_bit[w];
      end
    end
    return result;
  endfunction

  // INDIRECT AND RETURN-STACK HASHES
  function automatic logic [IndIdxW-1:0] ind_base_index(vaddr_t pc, priv_t priv,
                                                        asid_hash_t ctx_hash);
    return pc[10:5] ^ pc[16:11] ^ {ctx_hash, priv};
  endfunction

  // Table t counts from 0 for the table with the shortest history
  function automatic logic [IndIdxW-1:0] ind_tagged_index(vaddr_t pc, int unsigned t,
                                                          bkw_folds_t folds, path_t path,
                                                          priv_t priv, asid_hash_t ctx_hash);
    return pc[10:5] ^ folds.ind_idx[t] ^ path[6*t+:6] ^ {ctx_hash, priv};
  endfunction

  function automatic logic [IndTagW-1:0] ind_tagged_tag(
      vaddr_t pc, int unsigned t, bkw_folds_t folds, priv_t priv, asid_hash_t ctx_hash);
    return pc[19:11] ^ folds.ind_tag0[t] ^ {folds.ind_tag1[t][IndTagW-2:0], 1'b0} ^
        {ctx_hash, priv, 3'b000};
  endfunction

  // S1 DIRECTION TABLE HASHES
  // The IMLI count keeps the iterations of a short loop apart where the path repeats, and the
  // older path half is rotated so that a pattern of period five does not cancel out.
  function automatic logic [S1DirIdxW-1:0] s1_dir_index(vaddr_t pc, path_t path, imli_t imli);
    return pc[14:5] ^ {pc[4:1], pc[4:1], pc[2:1]} ^ path[9:0] ^ {path[12:10], path[19:13]} ^
        {imli[3:0], imli[7:4], 2'b00};
  endfunction

  function automatic logic [S1DirTagW-1:0] s1_dir_tag(vaddr_t pc);
    return pc[20:13] ^ {pc[4:1], 4'b0000};
  endfunction

  function automatic logic is_call(br_type_e br_type);
    return (br_type == BR_CALL) || (br_type == BR_INDCALL);
  endfunction

  function automatic logic is_indirect(br_type_e br_type);
    return (br_type == BR_IND) || (br_type == BR_INDCALL);
  endfunction

endpackage

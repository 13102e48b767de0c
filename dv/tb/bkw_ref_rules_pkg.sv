// Testbench rules and table hashes, written from the prediction, direction and target notes.
/* verilator lint_off UNUSEDSIGNAL */
package bkw_ref_rules_pkg;
  import bkw_pkg::BKW_CFG;
  import bkw_pkg::VaW;
  import bkw_pkg::OffW;
  import bkw_pkg::FtqIdxW;
  import bkw_pkg::BtbSetW;
  import bkw_pkg::BtbWayW;
  import bkw_pkg::BtbTagW;
  import bkw_pkg::BtbShortW;
  import bkw_pkg::BtbLongW;
  import bkw_pkg::BimIdxW;
  import bkw_pkg::BimLaneW;
  import bkw_pkg::TageProvW;
  import bkw_pkg::TageCtrW;
  import bkw_pkg::ScIdxW;
  import bkw_pkg::ScRowW;
  import bkw_pkg::ScBiasIdxW;
  import bkw_pkg::ImliOhIdxW;
  import bkw_pkg::ImliVecIdxW;
  import bkw_pkg::IndIdxW;
  import bkw_pkg::IndTagW;
  import bkw_pkg::S1DirIdxW;
  import bkw_pkg::S1DirTagW;
  import bkw_pkg::L2WayW;
  import bkw_pkg::L2SetW;
  import bkw_pkg::vaddr_t;
  import bkw_pkg::off_t;
  import bkw_pkg::window_t;
  import bkw_pkg::ftq_ptr_t;
  import bkw_pkg::path_t;
  import bkw_pkg::imli_t;
  import bkw_pkg::imli_vec_t;
  import bkw_pkg::priv_t;
  import bkw_pkg::asid_t;
  import bkw_pkg::asid_hash_t;
  import bkw_pkg::br_type_e;
  import bkw_pkg::BR_NONE;
  import bkw_pkg::BR_COND;
  import bkw_pkg::BR_JUMP;
  import bkw_pkg::BR_CALL;
  import bkw_pkg::BR_RET;
  import bkw_pkg::BR_IND;
  import bkw_pkg::BR_INDCALL;
  import bkw_pkg::table_grp_e;
  import bkw_pkg::bkw_sweep_t;
  import bkw_pkg::bkw_spec_op_t;
  import bkw_pkg::bkw_folds_t;
  import bkw_pkg::bkw_block_t;
  import bkw_pkg::bkw_outcome_t;
  import bkw_pkg::bkw_final_branch_t;
  import bkw_pkg::bkw_btb_entry_t;
  import bkw_pkg::bkw_l2_entry_t;
  import bkw_pkg::bkw_btb_resp_t;

  // CONSTANTS
  localparam logic [BimLaneW-1:0] BimLaneInit = 5'b10000;  // weakly not taken, hysteresis set

  // POINTERS AND GROUPS
  function automatic logic [FtqIdxW:0] ftq_ptr_dist(ftq_ptr_t a, ftq_ptr_t b, int unsigned depth);
    int unsigned index_a = a[FtqIdxW-1:0];
    int unsigned index_b = b[FtqIdxW-1:0];
    if (a[FtqIdxW] == b[FtqIdxW]) return (FtqIdxW + 1)'(index_a - index_b);
    return (FtqIdxW + 1)'(depth + index_a - index_b);
  endfunction

  function automatic logic group_closed(bkw_sweep_t sweep, table_grp_e grp);
    return sweep.active[grp] || sweep.off[grp];
  endfunction

  function automatic asid_hash_t asid_hash(asid_t asid);
    return asid[3:0] ^ asid[7:4] ^ asid[11:8] ^ asid[15:12];
  endfunction

  // ADDRESSES
  function automatic vaddr_t window_base(vaddr_t pc);
    return {pc[38:5], 5'b0};
  endfunction

  function automatic vaddr_t next_window(vaddr_t pc);
    window_t window = pc[38:5];
    window = window + 1'b1;
    return {window, 5'b0};
  endfunction

  function automatic vaddr_t slot_pc(vaddr_t start_pc, off_t off);
    return {start_pc[38:5], off, 1'b0};
  endfunction

  function automatic vaddr_t after_insn(vaddr_t pc, logic rvc);
    return rvc ? pc + 39'd2 : pc + 39'd4;
  endfunction

  function automatic vaddr_t window_pc(window_t window);
    return {window, 5'b0};
  endfunction

  // HISTORIES
  function automatic logic [1:0] ghist_bits(vaddr_t br_pc, vaddr_t target);
    logic b0 = br_pc[1] ^ br_pc[3] ^ br_pc[5] ^ target[2] ^ target[4];
    logic b1 = br_pc[2] ^ br_pc[4] ^ br_pc[6] ^ target[3] ^ target[5];
    return {b1, b0};
  endfunction

  function automatic path_t path_next(path_t path, vaddr_t br_pc);
    return {path[$bits(path_t)-3:0], br_pc[2:1] ^ br_pc[4:3]};
  endfunction

  // Later slot's write lands last
  function automatic imli_vec_t imli_vec_apply(imli_vec_t vec, bkw_spec_op_t op);
    imli_vec_t result = vec;
    for (int s = 0; s < 2; s++) if (op.vec_en[s]) result[op.vec_idx[s]] = op.vec_bit[s];
    return result;
  endfunction

  // MAIN BTB AND L2
  function automatic logic [BtbSetW-1:0] btb_set(vaddr_t pc);
    return pc[14:5] ^ pc[24:15];
  endfunction

  function automatic logic [BtbTagW-1:0] btb_tag(vaddr_t pc);
    return pc[22:15] ^ pc[32:25] ^ {2'b0, pc[38:33]};
  endfunction

  function automatic logic [L2WayW-1:0] l2_victim_way(off_t off);
    return off[1:0] ^ off[3:2];
  endfunction

  // TARGET FIELDS
  // Plain sum of the branch address and the sign-extended halfword distance
  function automatic vaddr_t field_target(vaddr_t br_pc, logic [BtbLongW-1:0] field,
                                          logic long_form);
    int unsigned width = long_form ? BtbLongW : BtbShortW;
    longint unsigned modulus = longint'(1) << width;
    longint unsigned low = (longint'(br_pc) >> 1) % modulus;
    longint unsigned stored = longint'(field) % modulus;
    longint unsigned distance = (stored - low + modulus) % modulus;
    longint signed halfwords = distance >= (modulus >> 1) ? longint'(distance) - longint'(modulus) :
                                                            longint'(distance);
    return vaddr_t'(longint'(br_pc) + 2 * halfwords);
  endfunction

  function automatic vaddr_t rebuild_target(window_t window, off_t off, logic [BtbLongW-1:0] field,
                                            logic long_form);
    return field_target({window, off, 1'b0}, field, long_form);
  endfunction

  // L2 AND SLOT RULES
  typedef bkw_btb_entry_t [BKW_CFG.btb_ways-1:0] main_ways_t;
  typedef bkw_l2_entry_t [BKW_CFG.l2_ways-1:0] l2_ways_t;

  // The tag enters twice, once shifted and once rotated, and the set can be recovered
  function automatic logic [L2SetW-1:0] l2_set(logic [BtbSetW-1:0] set, logic [BtbTagW-1:0] tag);
    return set ^ {tag, 2'b00} ^ {tag[1:0], 2'b00, tag[7:2]};
  endfunction

  function automatic logic [L2SetW-1:0] l2_set_of(vaddr_t pc);
    return l2_set(btb_set(pc), btb_tag(pc));
  endfunction

  function automatic logic l2_same_branch(bkw_l2_entry_t a, bkw_l2_entry_t b);
    return a.br_type != BR_NONE && a.tag == b.tag && a.priv == b.priv &&
        a.asid_hash == b.asid_hash && a.off == b.off;
  endfunction

  // Victim write way: the same branch, else the lowest invalid way, else by offset
  function automatic int l2_write_way(l2_ways_t ways, bkw_l2_entry_t victim);
    for (int w = 0; w < BKW_CFG.l2_ways; w++) if (l2_same_branch(ways[w], victim)) return w;
    for (int w = 0; w < BKW_CFG.l2_ways; w++) if (ways[w].br_type == BR_NONE) return w;
    return int'(l2_victim_way(victim.off));
  endfunction

  function automatic bkw_l2_entry_t l2_from_main(bkw_btb_entry_t entry, int way);
    bkw_l2_entry_t l2;
    l2.tag = entry.tag;
    l2.priv = entry.priv;
    l2.asid_hash = entry.asid_hash;
    l2.off = entry.off;
    l2.br_type = entry.br_type;
    l2.rvc = entry.rvc;
    l2.long_form = way >= 2;
    l2.target = l2.long_form ? entry.target : BtbLongW'(entry.target[BtbShortW-1:0]);
    return l2;
  endfunction

  // SLOT CANDIDATES
  // Main ways first, then L2 ways. A main way beats an L2 way at the same offset, and within
  // each group the higher way wins.
  function automatic bkw_btb_resp_t s1_candidates(vaddr_t pc, priv_t priv, asid_hash_t hash,
                                                  main_ways_t main, logic main_on, l2_ways_t l2,
                                                  logic l2_on);
    bkw_btb_resp_t resp = '0;
    int main_at[16];
    int l2_at[16];
    int count = 0;
    logic [BtbTagW-1:0] tag = btb_tag(pc);
    off_t start = pc[4:1];
    foreach (main_at[o]) begin
      main_at[o] = -1;
      l2_at[o] = -1;
    end
    resp.valid = main_on;

    for (int w = 0; w < BKW_CFG.btb_ways; w++) begin
      logic valid = main_on && main[w].br_type != BR_NONE;
      resp.meta.way_valid[w] = valid;
      resp.meta.way_off[w] = valid ? main[w].off : '0;
      resp.meta.way_hit[w] = valid && main[w].tag == tag && main[w].priv == priv &&
          main[w].asid_hash == hash;
      if (resp.meta.way_hit[w] && main[w].off >= start) main_at[main[w].off] = w;
    end
    resp.meta.l2_read = l2_on;
    if (main_on && l2_on)
      for (int w = 0; w < BKW_CFG.l2_ways; w++)
      if (l2[w].br_type != BR_NONE && l2[w].tag == tag && l2[w].priv == priv &&
          l2[w].asid_hash == hash && l2[w].off >= start)
        l2_at[l2[w].off] = w;

    for (int o = 0; o < 16; o++) begin
      vaddr_t br_pc = slot_pc(pc, off_t'(o));
      if (main_at[o] < 0 && l2_at[o] < 0) continue;
      if (count >= 2) begin
        resp.cut = 1'b1;
        break;
      end
      resp.slot[count].valid = 1'b1;
      resp.slot[count].off = off_t'(o);
      if (main_at[o] >= 0) begin
        bkw_btb_entry_t entry = main[main_at[o]];
        resp.slot[count].br_type = entry.br_type;
        resp.slot[count].rvc = entry.rvc;
        resp.slot[count].way = BtbWayW'(main_at[o]);
        resp.slot[count].target = field_target(br_pc, entry.target, main_at[o] >= 2);
      end else begin
        bkw_l2_entry_t entry = l2[l2_at[o]];
        resp.slot[count].br_type = entry.br_type;
        resp.slot[count].rvc = entry.rvc;
        resp.slot[count].way = '0;
        resp.slot[count].target = field_target(br_pc, entry.target, entry.long_form);
        resp.meta.slot_l2[count] = 1'b1;
      end
      count++;
    end
    return resp;
  endfunction

  // BTB RECORD PLACEMENT
  // Way of one placement of a record: the preferred way, else a way that hits at the offset,
  // else the lowest invalid allowed way, else the replacement way. Ways in used are taken by
  // earlier placements of the record. Returns -1 when nothing is left.
  function automatic int place_way(int preferred, logic [3:0] hit_at_off, logic [3:0] fits,
                                   logic [3:0] valid, logic [3:0] used, off_t off,
                                   logic short_fit, logic long_fit, output logic fill);
    logic [1:0] r = off[1:0] ^ off[3:2];
    int own;
    fill = 1'b0;
    if (preferred >= 0 && !used[preferred] && hit_at_off[preferred] && fits[preferred])
      return preferred;
    for (int w = 3; w >= 0; w--) if (!used[w] && hit_at_off[w] && fits[w]) return w;
    if (!short_fit && !long_fit) return -1;
    fill = 1'b1;
    for (int w = 0; w < 4; w++) if (!used[w] && !valid[w] && (short_fit || w >= 2)) return w;
    own = short_fit ? int'(r) : int'({1'b1, r[0]});
    if (used[own]) return -1;
    return own;
  endfunction

  // BIMODAL
  function automatic logic [BimIdxW-1:0] bim_row(vaddr_t pc);
    return pc[13:5] ^ pc[22:14];
  endfunction

  // TRAINING RANGE AND FINAL BRANCH
  function automatic logic trained_off(off_t off, off_t end_off, logic trap);
    return trap ? off < end_off : off <= end_off;
  endfunction

  function automatic bkw_final_branch_t find_final_branch(bkw_block_t block, bkw_outcome_t outcome);
    bkw_final_branch_t result = '0;
    result.extra = outcome.extra.valid && outcome.extra.taken &&
                   outcome.extra.off == block.end_off;
    for (int s = 0; s < 2; s++)
      result.slot_hit[s] = block.slot[s].valid && block.slot[s].off == block.end_off &&
                           outcome.slot[s].valid && outcome.slot[s].taken;
    result.found = !outcome.trap && block.taken && (result.extra || result.slot_hit != 2'b00);

    result.br_type = outcome.extra.br_type;
    result.rvc = outcome.extra.rvc;
    result.target = outcome.extra.target;
    if (result.extra || result.slot_hit == 2'b00) return result;

    result.slot = result.slot_hit[1];
    result.br_type = block.slot[result.slot].br_type;
    result.rvc = block.slot[result.slot].rvc;
    result.way = block.slot[result.slot].way;
    result.target = outcome.slot[result.slot].target;
    return result;
  endfunction

  // TAGE
  function automatic logic tage_confident(logic [TageProvW-1:0] provider, logic [TageCtrW-1:0] ctr);
    int signed value = $signed(ctr);
    if (provider == 0) return 1'b0;
    return value == -4 || value == -3 || value == 2 || value == 3;
  endfunction

  // CORRECTOR
  function automatic logic [ScBiasIdxW-3:0] sc_bias_row(vaddr_t pc);
    return pc[10:5] ^ pc[16:11];
  endfunction

  function automatic logic [ScRowW-1:0] sc_global_row(vaddr_t pc, logic [ScIdxW-1:0] fold);
    logic [ScIdxW-1:0] full = pc[12:5] ^ fold;
    return full[7:1];
  endfunction

  function automatic logic [ScRowW-1:0] sc_sic_row(vaddr_t pc, imli_t imli);
    return pc[11:5] ^ {pc[4:1], 3'b0} ^ imli[6:0];
  endfunction

  function automatic logic [ScRowW-1:0] sc_oh_row(vaddr_t pc, logic oh_j, logic oh_j1);
    logic [4:0] upper = pc[9:5] ^ {pc[4:1], 1'b0};
    return {upper, oh_j, oh_j1};
  endfunction

  // IMLI OUTCOME HISTORY
  function automatic logic [ImliOhIdxW-1:0] imli_oh_index(vaddr_t pc, logic [2:0] pos, imli_t imli);
    return {pc[9:5], pos} ^ {imli[4:0], imli[7:5]};
  endfunction

  function automatic logic [ImliVecIdxW-1:0] imli_vec_index(vaddr_t pc, logic [2:0] pos);
    return {pc[5], pos};
  endfunction

  // INDIRECT PREDICTOR
  function automatic logic [IndIdxW-1:0] ind_base_index(vaddr_t pc, priv_t priv,
                                                        asid_hash_t ctx_hash);
    return pc[10:5] ^ pc[16:11] ^ {ctx_hash, priv};
  endfunction

  // Table t counts from 0 for the shortest history
  function automatic logic [IndIdxW-1:0] ind_tagged_index(vaddr_t pc, int unsigned t,
                                                          bkw_folds_t folds, path_t path,
                                                          priv_t priv, asid_hash_t ctx_hash);
    logic [IndIdxW-1:0] path_bits = IndIdxW'(path >> (IndIdxW * t));
    return pc[10:5] ^ folds.ind_idx[t] ^ path_bits ^ {ctx_hash, priv};
  endfunction

  function automatic logic [IndTagW-1:0] ind_tagged_tag(
      vaddr_t pc, int unsigned t, bkw_folds_t folds, priv_t priv, asid_hash_t ctx_hash);
    logic [IndTagW-1:0] shifted = IndTagW'({folds.ind_tag1[t], 1'b0});
    return pc[19:11] ^ folds.ind_tag0[t] ^ shifted ^ {ctx_hash, priv, 3'b0};
  endfunction

  // S1 DIRECTION TABLE
  function automatic logic [S1DirIdxW-1:0] s1_dir_index(vaddr_t pc, path_t path, imli_t imli);
    return pc[14:5] ^ {pc[4:1], pc[4:1], pc[2:1]} ^ path[9:0] ^ {path[12:10], path[19:13]} ^
           {imli[3:0], imli[7:4], 2'b0};
  endfunction

  function automatic logic [S1DirTagW-1:0] s1_dir_tag(vaddr_t pc);
    return pc[20:13] ^ {pc[4:1], 4'b0};
  endfunction

  // BRANCH TYPES
  function automatic logic is_call(br_type_e br_type);
    return br_type == BR_CALL || br_type == BR_INDCALL;
  endfunction

  function automatic logic is_indirect(br_type_e br_type);
    return br_type == BR_IND || br_type == BR_INDCALL;
  endfunction
endpackage

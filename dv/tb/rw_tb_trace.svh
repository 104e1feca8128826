// =============================================================================
// rw_tb_trace.svh
// Trace-port checks of trackers, slots and filter
// =============================================================================

class rw_tb_trace;

  int sid;
  rw_tb_ref ref_m;

  bit allow_bad_row;
  bit print;
  longint records;
  longint seq_next;
  bit seq_started;

  // Trackers: allocated, and armed for a fast release
  bit trk_active[int];
  bit trk_armed[int];
  bit trk_err_saved[int];
  rw_addr_t trk_addr[int];

  // Slots in use, with the tracker holding each and whether it is the
  // tracker's victim slot
  int slot_trk[int];
  bit slot_victim[int];

  // Slots that link data has reached since their allocation
  bit sunk[int];

  // Filter image, by set and way
  rw_sfway_t filter[int];

  // Trackers of each kind busy now and at most, and snoops taken while
  // every tracker of a kind was busy
  int busy[4];
  int peak[4];
  int snoops_full[4];

  // Cycles in which a BackInv waited at the head of the link snoop queue
  // for data headers pushed before it, with a credit in hand
  int snoop_held;

  // Quiesce step written, and the stopped events that may still retire
  // after the write. At most one event a stage of the engine, and one more
  // in the cycle the step register takes the write, was admitted before the
  // step took effect. Holds in lookup delay their commit by any number of
  // cycles, so the allowance is a count. It ends when the bridge reports the
  // step's idle bit, as every event taken before the write is counted in
  // that bit, and it is not given again when a step is lowered.
  localparam int QSC_IN_FLIGHT = 6;
  int qsc_late;
  int qsc_step;

  // Transitions on the probe lines, which no model uses
  bit probe_vld;
  rw_addr_t probe;
  int probe_records;

  // Transitions retired, by table index, and replays of agent-side
  // requests put back for lack of an unpinned filter way
  int row_hits[int];
  int way_retries;

  // Home-side trackers waiting in H_DONE for the late answer after their
  // timeout, and the count of timeouts and late answers seen
  localparam rw_state_t H_DONE = 4'd14;
  bit timed_out[int];
  int timeouts;
  int late_answers;

  // Timeout settings that the test writes, or their reset values, and the
  // cycle of every active tracker's last transition. A timeout retires
  // within the window of the interface specification, section 7.2, which
  // grows by TO_ENTRY_CYCLES for every entry of the tracker's bank and by
  // TO_COMMIT_CYCLES for the last commit.
  int to_epoch;
  int to_limit;
  longint last_at[int];

  // Escalation limit as written by the test, 2 after reset and 0 when only
  // the timeout limit is given. A request tracker reaches age ESC at most
  // ESC ticks after its last transition, and the sweep judges it within one
  // pass of its bank (N_OTRK or N_ITRK cycles) plus repeated reads. The
  // flag then takes a cycle, and events that select took before it still
  // retire through lookup holds, table read, execute, commit and the trace
  // register. A new request of the side must not retire once a tracker is
  // older than ESC * to_epoch + the pass + ESC_SLACK cycles.
  localparam int ESC_SLACK = 64;
  int esc_limit;

  // Headers of a faulty peer that name a free tracker, by tracker, and the
  // records they raised. In a test with such headers every record is also
  // checked for a code of its tracker's side.
  bit side_check;
  rw_op_e fault_op[int];
  int fault_records;

  // Records that log a protocol error, and the first of them, for the
  // error log check
  int err_records;
  rw_trc_t err_first;

  // Link writebacks of the home-proxy side. A line may be written back on
  // the link once for every dirty WrData that a local writer gave the
  // bridge and every late CompData that an expired tracker took in H_DONE
  // (protocol specification, sections 4.3 and 7.1). A writeback that crossed
  // a snoop still holds its grant, as its data reached the bridge first.
  // WrData is sent only for a WriteBack so granted that got WrGo.
  int wb_grants[rw_addr_t];
  int wb_open[rw_addr_t];
  int wb_go[rw_addr_t];
  int wb_sent;
  int wb_late_grants;

  // Poison of the dirty data that answered each pending victim's BackInv,
  // kept from its arrival until the victim's WrData. The line taken again
  // as a victim (its way written pending), a later BackInv or a link request
  // of the line drops it, so a victim finished without an answer, as after
  // peer loss, is never judged by an answer to an earlier BackInv.
  bit victim_data[rw_addr_t];

  function new(rw_tb_ref model, int socket);
    ref_m          = model;
    sid            = socket;
    allow_bad_row  = 1'b0;
    print          = 1'b0;
    records        = 0;
    seq_next       = 0;
    seq_started    = 1'b0;
    timeouts       = 0;
    late_answers   = 0;
    way_retries    = 0;
    snoop_held     = 0;
    qsc_step       = 0;
    qsc_late       = 0;
    probe_vld      = 1'b0;
    probe          = '0;
    probe_records  = 0;
    side_check     = 1'b0;
    fault_records  = 0;
    err_records    = 0;
    err_first      = '0;
    wb_sent        = 0;
    wb_late_grants = 0;
    if (!$value$plusargs("to_epoch=%d", to_epoch)) to_epoch = 'h1000;
    if (!$value$plusargs("to_limit=%d", to_limit)) to_limit = 'hF;
    if (!$value$plusargs("esc_limit=%d", esc_limit)) begin
      esc_limit = $test$plusargs("to_limit=") ? 0 : 2;
    end
    for (int kind = 0; kind < 4; kind++) begin
      busy[kind]        = 0;
      peak[kind]        = 0;
      snoops_full[kind] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------------

  function void take_trk(int trk, rw_addr_t addr);
    if (timed_out.exists(trk)) begin
      ref_m.error($sformatf("s%0d trace: tracker %0d allocated before its late answer", sid, trk));
    end
    if (trk_active.exists(trk)) begin
      ref_m.error($sformatf("s%0d trace: tracker %0d allocated while in use", sid, trk));
    end
    trk_active[trk] = 1'b1;
    trk_armed.delete(trk);
    trk_err_saved.delete(trk);
    trk_addr[trk] = addr;
    count_busy(trk_kind(rw_trk_t'(trk)), 1);
  endfunction

  // A freed tracker must have given back every slot it held
  function void free_trk(int trk, string how);
    if (!trk_active.exists(trk)) begin
      ref_m.error($sformatf("s%0d trace: tracker %0d %s while not in use", sid, trk, how));
      return;
    end
    foreach (slot_trk[slot]) begin
      if (slot_trk[slot] == trk) begin
        ref_m.error($sformatf(
                    "s%0d trace: tracker %0d %s while holding %s %0d",
                    sid,
                    trk,
                    how,
                    slot_victim[slot] ? "victim slot" : "slot",
                    slot
                    ));
      end
    end
    trk_active.delete(trk);
    trk_armed.delete(trk);
    trk_err_saved.delete(trk);
    trk_addr.delete(trk);
    last_at.delete(trk);
    count_busy(trk_kind(rw_trk_t'(trk)), -1);
  endfunction

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------

  function void take_slot(int slot, int trk, bit vic);
    if (slot_trk.exists(slot) && timed_out.exists(slot_trk[slot])) begin
      ref_m.error($sformatf(
                  "s%0d trace: slot %0d of timed-out tracker %0d allocated before its late answer",
                  sid,
                  slot,
                  slot_trk[slot]
                  ));
    end
    if (slot_trk.exists(slot)) begin
      ref_m.error($sformatf(
                  "s%0d trace: %s %0d allocated to tracker %0d while held by tracker %0d",
                  sid,
                  vic ? "victim slot" : "slot",
                  slot,
                  trk,
                  slot_trk[slot]
                  ));
    end
    slot_trk[slot]    = trk;
    slot_victim[slot] = vic;
    sunk.delete(slot);
  endfunction

  function void free_slot(int slot, int trk, bit vic);
    if (!slot_trk.exists(slot)) begin
      ref_m.error($sformatf(
                  "s%0d trace: %s %0d freed by tracker %0d while not in use",
                  sid,
                  vic ? "victim slot" : "slot",
                  slot,
                  trk
                  ));
      return;
    end
    if (slot_victim[slot] != vic) begin
      ref_m.error($sformatf(
                  "s%0d trace: slot %0d freed as a %s slot, allocated as a %s slot",
                  sid,
                  slot,
                  vic ? "victim" : "data",
                  slot_victim[slot] ? "victim" : "data"
                  ));
    end
    slot_trk.delete(slot);
    slot_victim.delete(slot);
  endfunction

  // Link data of variant 0 frees the tracker's data slot after its read,
  // which the record does not report, so the free is counted here. Under
  // t_hold the message reads the holder's slot.
  function void free_on_read(int trk, rw_trc_t rec);
    bit reads;
    if (rec.tent.t_hold && rec.holder_vld) begin
      trk = int'(rec.holder);
    end
    reads = 1'b0;
    if (rec.tent.msg0.dst == OQ_LNK_DAT && rec.tent.msg0.var_ == 2'd0) reads = 1'b1;
    if (rec.tent.msg1.dst == OQ_LNK_DAT && rec.tent.msg1.var_ == 2'd0) reads = 1'b1;
    if (!reads) begin
      return;
    end
    foreach (slot_trk[slot]) begin
      if (slot_trk[slot] == trk && !slot_victim[slot]) begin
        if (rec.slot_free && int'(rec.slot_freed) == slot) begin
          return;
        end
        free_slot(slot, trk, 1'b0);
        return;
      end
    end
    // A grant of the stored state I goes out as ErrRsp and reads no slot,
    // because the row that saved the home's ErrRsp freed the slot
    if (!rec.slot_free && !(grants_stored(rec) && trk_err_saved.exists(trk))) begin
      ref_m.error($sformatf("s%0d trace: tracker %0d sends link data without a slot", sid, trk));
    end
  endfunction

  function bit grants_stored(rw_trc_t rec);
    return (rec.tent.msg0.dst == OQ_LNK_DAT && rec.tent.msg0.op == OP_COMP_DATA &&
            rec.tent.msg0.st == MST_TRK) ||
           (rec.tent.msg1.dst == OQ_LNK_DAT && rec.tent.msg1.op == OP_COMP_DATA &&
            rec.tent.msg1.st == MST_TRK);
  endfunction

  function int slots_in_use();
    return slot_trk.num();
  endfunction

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------

  function void show(rw_trc_t rec);
    string text;
    text = $sformatf(
        "[%0d] s%0d trace %0d trk %0d idx %h line %h",
        ref_m.now,
        sid,
        rec.seq,
        rec.trk,
        rec.tidx,
        rec.addr
    );
    if (!rec.frel) text = {text, $sformatf(" row %h", rec.tent)};
    if (rec.holder_vld) text = {text, $sformatf(" holder %0d", rec.holder)};
    if (rec.frel) text = {text, " frel"};
    if (rec.trk_alloc) text = {text, " alloc"};
    if (rec.trk_free) text = {text, " free"};
    if (rec.slot_alloc) text = {text, $sformatf(" slot+%0d", rec.slot)};
    if (rec.slot_free) text = {text, $sformatf(" slot-%0d", rec.slot_freed)};
    if (rec.vslot_alloc) text = {text, $sformatf(" vslot+%0d", rec.vslot)};
    if (rec.vslot_free) text = {text, $sformatf(" vslot-%0d", rec.vslot_freed)};
    if (rec.sf_wr) begin
      text = {text, $sformatf(" sf %0d.%0d %h", rec.sf_set, rec.sf_way, rec.sf_new)};
    end
    if (rec.bad_row) text = {text, " bad"};
    if (rec.rel_vld) text = {text, $sformatf(" rel %0d", rec.rel_trk)};
    if (rec.rel_slot_free) text = {text, $sformatf(" rslot-%0d", rec.rel_slot)};
    if (rec.rel_vslot_free) text = {text, $sformatf(" rvslot-%0d", rec.rel_vslot)};
    $display("%s", text);
  endfunction

  // ---------------------------------------------------------------------------
  // Rows, snoops under full trackers, timeouts
  // ---------------------------------------------------------------------------

  static function bit snoop_code(rw_ecode_e code);
    case (code)
      EV_H_L_SNPS, EV_H_L_SNPU, EV_H_L_BINV: return 1'b1;
      default: return (code >= EV_A_F_SNPS) && (code < EV_A_F_COMPDATA);
    endcase
  endfunction

  static function bit late_answer_code(rw_ecode_e code);
    case (code)
      EV_H_L_COMPDATA, EV_H_L_COMP, EV_H_L_WRGO, EV_H_L_OWNED, EV_H_L_STALE, EV_H_L_ERR,
          EV_H_PEERLOST:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // After peer loss the hardware completes a new fabric request with an
  // error and arms its tracker, with an all-zero entry in the record
  static function bit error_completion(rw_trc_t rec);
    rw_ecode_e code;
    code = rw_ecode_e'(rec.tidx[ECODE_W-1:0]);
    return rec.tent == '0 && rec.trk_alloc && code <= EV_H_F_CLU;
  endfunction

  // A new snoop is counted against the trackers busy before its own record
  function void count_row(rw_trc_t rec);
    rw_ecode_e code;
    int        size [4];
    code                     = rw_ecode_e'(rec.tidx[ECODE_W-1:0]);
    row_hits[int'(rec.tidx)] = row_hits.exists(int'(rec.tidx)) ? row_hits[int'(rec.tidx)] + 1 : 1;
    size[KIND_OTRK]          = N_OTRK;
    size[KIND_ITRK]          = N_ITRK;
    size[KIND_SNP_OUT]       = N_SNP_OUT;
    size[KIND_SNP_IN]        = N_SNP_IN;
    if (rec.tent == '0 && !rec.trk_alloc && code >= EV_A_L_RDS && code <= EV_A_L_RDU_NH) begin
      way_retries++;
    end
    if (rec.trk_alloc && snoop_code(code)) begin
      for (int kind = 0; kind < 4; kind++) begin
        if (busy[kind] >= size[kind]) begin
          snoops_full[kind]++;
        end
      end
    end
  endfunction

  function void note_snoop_held();
    snoop_held++;
  endfunction

  function void quiesce(int step);
    if (step > qsc_step) begin
      qsc_late = 0;
    end
    qsc_step = step;
  endfunction

  function void quiesce_idle();
    qsc_late = QSC_IN_FLIGHT;
  endfunction

  // A new event of a source that the quiesce step stops is never admitted
  function void check_quiesce(rw_trc_t rec, bit fresh);
    rw_ecode_e code;
    string     what;
    code = rw_ecode_e'(rec.tidx[ECODE_W-1:0]);
    what = "";
    if (!fresh || qsc_step == 0) begin
      return;
    end
    if (code <= EV_H_F_EVICT) begin
      what = "fabric request";
    end else if (qsc_step >= 2 && code >= EV_A_L_RDS && code < EV_A_F_SNPS) begin
      what = "link request";
    end else if (qsc_step >= 3 && code >= EV_A_F_SNPS && code < EV_A_F_COMPDATA) begin
      what = "fabric snoop";
    end else if (qsc_step >= 3 && code inside {EV_H_L_SNPS, EV_H_L_SNPU, EV_H_L_BINV}) begin
      what = "link snoop";
    end
    if (what != "" && qsc_late < QSC_IN_FLIGHT) begin
      qsc_late++;
    end else if (what != "") begin
      ref_m.error($sformatf(
                  "s%0d trace: new %s %s admitted at quiesce step %0d, line %h",
                  sid,
                  what,
                  code.name(),
                  qsc_step,
                  rec.addr
                  ));
    end
  endfunction

  // Entries swept by the bank of a tracker: the outbound bank, or the
  // inbound bank with both snoop kinds
  function int to_bank_size(int trk);
    if (trk_kind(rw_trk_t'(trk)) == KIND_OTRK) begin
      return N_OTRK;
    end
    return N_ITRK + N_SNP_OUT + N_SNP_IN;
  endfunction

  // A timeout never gives back its tracker or slot. A home-side tracker
  // that moves to H_DONE keeps both until its late link answer or peer loss,
  // and nothing else may free it in between.
  function void check_timeout(rw_trc_t rec);
    int        trk;
    rw_ecode_e code;
    trk  = int'(rec.trk);
    code = rw_ecode_e'(rec.tidx[ECODE_W-1:0]);
    if (code == EV_H_TIMEOUT || code == EV_A_TIMEOUT) begin
      timeouts++;
      if (to_epoch == 0 || to_limit == 0) begin
        ref_m.error($sformatf("s%0d trace: tracker %0d timed out with timeouts off", sid, trk));
      end else if (last_at.exists(trk)) begin
        longint age;
        longint earliest;
        longint latest;
        age = ref_m.now - last_at[trk];
        earliest = (longint'(to_limit) - 1) * longint'(to_epoch);
        latest = longint'(to_bank_size(trk)) * longint'(TO_ENTRY_CYCLES) +
            longint'(TO_COMMIT_CYCLES);
        // A pass longer than the stamp range can pass a wrapped age by once
        if (longint'(to_epoch) * (longint'(2 ** EPOCH_W) - longint'(to_limit)) <= latest) begin
          latest += longint'(2 ** EPOCH_W) * longint'(to_epoch);
        end
        latest += longint'(to_limit) * longint'(to_epoch);
        if (age < earliest || age > latest) begin
          ref_m.error($sformatf(
                      "s%0d trace: tracker %0d timed out %0d cycles after its last transition (window %0d to %0d)",
                      sid,
                      trk,
                      age,
                      earliest,
                      latest
                      ));
        end
      end
      if (rec.trk_free || rec.slot_free || rec.vslot_free) begin
        ref_m.error($sformatf(
                    "s%0d trace: timeout of tracker %0d gives back its ID or a slot", sid, trk));
      end
      if (code == EV_H_TIMEOUT && rec.tent.nxt == H_DONE && !rec.tent.t_hold) begin
        timed_out[trk] = 1'b1;
      end
    end else if (timed_out.exists(trk) && (rec.trk_free || late_answer_code(code))) begin
      // A late grant is written back, so its late answer need not free. A
      // resend that the timeout moved shows that no link request was out.
      if (late_answer_code(code)) begin
        late_answers++;
      end else if (code != EV_H_RESEND || rec.tidx[TIDX_W-1:ECODE_W] != ST_IDLE) begin
        ref_m.error($sformatf(
                    "s%0d trace: tracker %0d freed by %s after its timeout, before its late answer",
                    sid,
                    trk,
                    code.name()
                    ));
      end
      timed_out.delete(trk);
    end
  endfunction

  // Escalation stops new fabric requests behind an old outbound tracker and
  // new link requests behind an old inbound request tracker
  function void check_escalation(rw_trc_t rec, bit fresh);
    rw_ecode_e code;
    rw_kind_e  kind;
    string     what;
    longint    bound;
    code = rw_ecode_e'(rec.tidx[ECODE_W-1:0]);
    if (!fresh || esc_limit == 0 || to_epoch == 0) begin
      return;
    end
    if (code <= EV_H_F_EVICT) begin
      kind  = KIND_OTRK;
      what  = "fabric request";
      bound = longint'(N_OTRK);
    end else if (code >= EV_A_L_RDS && code < EV_A_F_SNPS) begin
      kind  = KIND_ITRK;
      what  = "link request";
      bound = longint'(N_ITRK);
    end else begin
      return;
    end
    bound += longint'(esc_limit) * longint'(to_epoch) + longint'(ESC_SLACK);
    foreach (last_at[trk]) begin
      longint age;
      age = ref_m.now - last_at[trk];
      if (age > bound && trk_active.exists(trk) && trk_kind(rw_trk_t'(trk)) == kind) begin
        ref_m.error($sformatf(
                    "s%0d trace: new %s %s, line %h, admitted with tracker %0d idle %0d cycles (bound %0d)",
                    sid,
                    what,
                    code.name(),
                    rec.addr,
                    trk,
                    age,
                    bound
                    ));
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Link writebacks
  // ---------------------------------------------------------------------------

  // Dirty WrData from a local writer reaches the bridge
  function void local_wrdata(rw_addr_t addr);
    wb_grants[addr] = wb_grants.exists(addr) ? wb_grants[addr] + 1 : 1;
  endfunction

  // A timed-out tracker takes its late CompData, which it writes back
  function void late_grant(rw_trc_t rec);
    rw_ecode_e code;
    rw_state_t st;
    code = rw_ecode_e'(rec.tidx[ECODE_W-1:0]);
    st   = rec.tidx[TIDX_W-1:ECODE_W];
    if (code == EV_H_L_COMPDATA && st == H_DONE) begin
      wb_grants[rec.addr] = wb_grants.exists(rec.addr) ? wb_grants[rec.addr] + 1 : 1;
      wb_late_grants++;
    end
  endfunction

  // A header taken by the link layer from this bridge
  function void link_sent(rw_lhdr_t hdr);
    if (hdr.op == OP_BACK_INV && hdr.vc == VC_SNP) begin
      victim_data.delete(hdr.addr);
    end
    if (hdr.op == OP_WRITE_BACK && hdr.vc == VC_REQ) begin
      wb_sent++;
      if (!wb_grants.exists(hdr.addr) || wb_grants[hdr.addr] == 0) begin
        ref_m.error($sformatf(
                    "s%0d link: WriteBack of line %h from tracker %0d, which the bridge was never granted",
                    sid,
                    hdr.addr,
                    hdr.src_trk
                    ));
        return;
      end
      wb_grants[hdr.addr]--;
      wb_open[hdr.addr] = wb_open.exists(hdr.addr) ? wb_open[hdr.addr] + 1 : 1;
    end else if (hdr.op == OP_WR_DATA && hdr.vc == VC_DAT) begin
      if (!wb_go.exists(hdr.addr) || wb_go[hdr.addr] == 0) begin
        ref_m.error($sformatf(
                    "s%0d link: WrData of line %h from tracker %0d without a granted WriteBack that got WrGo",
                    sid,
                    hdr.addr,
                    hdr.src_trk
                    ));
        return;
      end
      wb_go[hdr.addr]--;
    end
  endfunction

  // A header that the bridge receives from the link
  function void link_received(rw_lhdr_t hdr);
    if (hdr.vc == VC_REQ) begin
      victim_data.delete(hdr.addr);
    end else if (hdr.vc == VC_DAT && hdr.op == OP_SNP_RSP_DATA && victim_pending(hdr.addr)) begin
      victim_data[hdr.addr] = hdr.poison;
    end
    if ((hdr.op != OP_WR_GO && hdr.op != OP_STALE) || hdr.vc != VC_RSP || !wb_open.exists(
            hdr.addr
        ) || wb_open[hdr.addr] == 0) begin
      return;
    end
    wb_open[hdr.addr]--;
    if (hdr.op == OP_WR_GO) begin
      wb_go[hdr.addr] = wb_go.exists(hdr.addr) ? wb_go[hdr.addr] + 1 : 1;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Faulty peer
  // ---------------------------------------------------------------------------

  static function bit home_side(rw_kind_e kind);
    return kind == KIND_OTRK || kind == KIND_SNP_IN;
  endfunction

  function void expect_fault(int trk, rw_op_e op);
    if (fault_op.exists(trk)) begin
      ref_m.error($sformatf("s%0d: two faulty headers name free tracker %0d at once", sid, trk));
    end
    fault_op[trk] = op;
  endfunction

  // Every event is keyed with a code of its tracker's side
  function void check_side(rw_trc_t rec);
    rw_ecode_e code;
    rw_kind_e  kind;
    string     side;
    code = rw_ecode_e'(rec.tidx[ECODE_W-1:0]);
    kind = trk_kind(rec.trk);
    side = (code < EV_A_L_RDS) ? "home" : "agent";
    if ((code < EV_A_L_RDS) != home_side(kind)) begin
      ref_m.error($sformatf(
                  "s%0d trace: tracker %0d (%s) keyed with code %0d, a code of the %s side",
                  sid,
                  rec.trk,
                  kind.name(),
                  code,
                  side
                  ));
    end
  endfunction

  // A free tracker is idle, and a row executed as not valid for a response
  // drops it with no tracker, slot or filter action
  function void fault_record(rw_trc_t rec);
    int        trk;
    rw_kind_e  kind;
    rw_state_t st;
    trk  = int'(rec.trk);
    kind = trk_kind(rec.trk);
    st   = rec.tidx[TIDX_W-1:ECODE_W];
    fault_records++;
    $display("[%0d] s%0d trace: %s from the peer to free tracker %0d (%s) took index %h%s",
             ref_m.now, sid, fault_op[trk].name(), trk, kind.name(), rec.tidx,
             rec.bad_row ? ", row not valid" : "");
    fault_op.delete(trk);
    check_side(rec);
    if (rw_ecode_e'(rec.tidx[ECODE_W-1:0]) != (home_side(kind) ? EV_H_L_ERR : EV_A_F_ERR)) begin
      ref_m.error($sformatf(
                  "s%0d trace: faulty header to tracker %0d keyed with code %0d, not its side's error code",
                  sid,
                  trk,
                  rec.tidx[ECODE_W-1:0]
                  ));
    end
    if (st != ST_IDLE) begin
      ref_m.error($sformatf("s%0d trace: free tracker %0d keyed in state %0d", sid, trk, st));
    end
    if (rec.bad_row && (rec.trk_free || rec.slot_alloc || rec.slot_free || rec.vslot_alloc ||
                        rec.vslot_free || rec.sf_wr)) begin
      ref_m.error($sformatf(
                  "s%0d trace: dropped answer to tracker %0d changes a tracker, slot or way",
                  sid,
                  trk
                  ));
    end
  endfunction

  function void note_error(rw_trc_t rec);
    if (!rec.bad_row && rec.tent.err == '0) begin
      return;
    end
    if (err_records == 0) begin
      err_first = rec;
    end
    err_records++;
  endfunction

  function int faults_open();
    return fault_op.num();
  endfunction

  // ---------------------------------------------------------------------------
  // Record and commit
  // ---------------------------------------------------------------------------

  function void record(rw_trc_t rec);
    int trk;
    bit fault;
    records++;
    trk   = int'(rec.trk);
    fault = !rec.frel && !rec.trk_alloc && fault_op.exists(trk) && !trk_active.exists(trk);
    if (print) begin
      show(rec);
    end

    if (seq_started && longint'(rec.seq) != (seq_next & 64'hFFFF_FFFF)) begin
      ref_m.error($sformatf("s%0d trace: retire number %0d, expected %0d", sid, rec.seq, seq_next));
    end
    seq_started = 1'b1;
    seq_next    = longint'(rec.seq) + 1;
    if (probe_vld && !rec.frel && rec.addr >= probe && rec.addr < probe + 4) begin
      probe_records++;
    end

    if (rec.bad_row && !allow_bad_row && !fault) begin
      ref_m.error(
          $sformatf(
          "s%0d trace: invalid row at index %h, tracker %0d, line %h", sid, rec.tidx, trk, rec.addr
          ));
    end

    // A record of a fast release alone has no table entry and carries the
    // release in the same fields as a release riding with a commit
    if (rec.frel) begin
      if (rec.trk_alloc || rec.slot_alloc || rec.vslot_alloc || rec.trk_free || rec.slot_free ||
          rec.vslot_free || rec.sf_wr) begin
        ref_m.error($sformatf("s%0d trace: fast release of tracker %0d carries a commit", sid, trk
                    ));
      end
      if (!rec.rel_vld) begin
        ref_m.error($sformatf("s%0d trace: fast release record %0d names no tracker", sid, rec.seq
                    ));
      end
    end else begin
      if (fault) begin
        fault_record(rec);
      end else if (side_check) begin
        check_side(rec);
      end
      note_error(rec);
      commit(rec);
    end

    // A fast release riding with the commit is applied after it
    if (rec.rel_vld) begin
      fast_release(rec);
    end
  endfunction

  function void commit(rw_trc_t rec);
    int trk;
    trk = int'(rec.trk);
    check_quiesce(rec, !trk_active.exists(trk));
    check_escalation(rec, !trk_active.exists(trk));
    count_row(rec);

    // Allocations, then what the row gives back
    if (rec.trk_alloc) take_trk(trk, rec.addr);
    if (rec.slot_alloc) take_slot(int'(rec.slot), trk, 1'b0);
    if (rec.vslot_alloc) take_slot(int'(rec.vslot), trk, 1'b1);
    free_on_read(trk, rec);
    if (!rec.bad_row && rec.tent.save && rw_ecode_e'(rec.tidx[ECODE_W-1:0]) == EV_A_F_ERR) begin
      trk_err_saved[(rec.tent.t_hold && rec.holder_vld) ? int'(rec.holder) : trk] = 1'b1;
    end
    if (rec.slot_free) free_slot(int'(rec.slot_freed), trk, 1'b0);
    if (rec.vslot_free) free_slot(int'(rec.vslot_freed), trk, 1'b1);
    check_timeout(rec);
    late_grant(rec);

    // An event of an existing tracker dropped on a row that is not valid
    // writes no state, so it leaves the age running
    if (!rec.bad_row || rec.trk_alloc) begin
      last_at[trk] = ref_m.now;
    end
    if (rec.tent.t_hold && rec.holder_vld) begin
      last_at[int'(rec.holder)] = ref_m.now;
    end
    if (rec.trk_free) begin
      free_trk(trk, "freed");
    end else if (trk_active.exists(
            trk
        ) && (rec.tent.frel != FREL_NONE || rec.bad_row || error_completion(
            rec
        ))) begin
      trk_armed[trk] = 1'b1;
    end

    // Filter: the old value of every write must be what was last written
    if (rec.sf_wr) begin
      int        key;
      rw_sfway_t old;
      key = int'(rec.sf_set) * SF_WAYS + int'(rec.sf_way);
      old = filter.exists(key) ? filter[key] : '0;
      if (rec.sf_old_vld && old.st != FST_I && rec.sf_old != old) begin
        ref_m.error($sformatf(
                    "s%0d trace: filter set %0d way %0d read %h after writing %h",
                    sid,
                    rec.sf_set,
                    rec.sf_way,
                    rec.sf_old,
                    old
                    ));
      end
      if (rec.sf_new.pend && !(old.pend && old.tag == rec.sf_new.tag)) begin
        victim_data.delete({rec.sf_new.tag, rec.sf_set});
      end
      filter[key] = rec.sf_new;
    end
  endfunction

  function void fast_release(rw_trc_t rec);
    int rel;
    rel = int'(rec.rel_trk);
    if (trk_active.exists(rel) && !trk_armed.exists(rel)) begin
      ref_m.error($sformatf("s%0d trace: tracker %0d fast-released without being armed", sid, rel));
    end
    if (timed_out.exists(rel)) begin
      ref_m.error($sformatf(
                  "s%0d trace: tracker %0d fast-released after its timeout, before its late answer",
                  sid,
                  rel
                  ));
      timed_out.delete(rel);
    end
    if (rec.rel_slot_free) free_slot(int'(rec.rel_slot), rel, 1'b0);
    if (rec.rel_vslot_free) free_slot(int'(rec.rel_vslot), rel, 1'b1);
    free_trk(rel, "fast-released");
  endfunction

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------

  // Every local line that the peer holds is valid or pending in the filter,
  // or is locked by an active inbound tracker that has not yet written it
  function bit covers(rw_addr_t addr);
    rw_set_t set;
    set = addr_set(addr);
    for (int way = 0; way < SF_WAYS; way++) begin
      int key;
      key = int'(set) * SF_WAYS + way;
      if (filter.exists(
              key
          ) && filter[key].tag == addr_tag(
              addr
          ) && (filter[key].st != FST_I || filter[key].pend)) begin
        return 1'b1;
      end
    end
    foreach (trk_addr[trk]) begin
      if (trk_addr[trk] == addr && trk_kind(rw_trk_t'(trk)) == KIND_ITRK) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The line is a back-invalidation victim still pending in its way
  function bit victim_pending(rw_addr_t addr);
    rw_set_t set;
    set = addr_set(addr);
    for (int way = 0; way < SF_WAYS; way++) begin
      int key;
      key = int'(set) * SF_WAYS + way;
      if (filter.exists(key) && filter[key].tag == addr_tag(addr) && filter[key].pend) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void check_inclusion(rw_addr_t addr, string who);
    if (!covers(addr)) begin
      ref_m.error($sformatf("s%0d filter: line %h held by %s is not in the filter", sid, addr, who
                  ));
    end
  endfunction

  // A BackInv sent on the link names the victim slot that the trace shows
  // its tracker holding
  function void check_victim(int slot, int trk);
    if (!slot_trk.exists(slot) || !slot_victim[slot] || slot_trk[slot] != trk) begin
      ref_m.error($sformatf(
                  "s%0d link: BackInv of tracker %0d names slot %0d, which %s",
                  sid,
                  trk,
                  slot,
                  !slot_trk.exists(
                      slot
                  ) ? "is not in use" : $sformatf(
                      "tracker %0d holds as a %s slot",
                      slot_trk[slot],
                      slot_victim[slot] ? "victim" : "data"
                  )
                  ));
    end
  endfunction

  // Data arriving from the link lands in a slot reserved before the request
  function void check_sink(int slot);
    sunk[slot] = 1'b1;
    if (!slot_trk.exists(slot)) begin
      ref_m.error($sformatf("s%0d link data for slot %0d, which is not reserved", sid, slot));
    end
  endfunction

  function void count_busy(rw_kind_e kind, int change);
    busy[int'(kind)] += change;
    if (busy[int'(kind)] > peak[int'(kind)]) begin
      peak[int'(kind)] = busy[int'(kind)];
    end
  endfunction

  function int trk_in_use();
    return trk_active.num();
  endfunction

endclass

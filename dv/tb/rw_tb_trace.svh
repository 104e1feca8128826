// =============================================================================
// rw_tb_trace.svh
// Trace-port checks of trackers, slots and filter
// =============================================================================

class rw_tb_trace;

  int sid;
  rw_tb_ref ref_m;

  bit allow_bad_row;
  longint records;
  longint seq_next;
  bit seq_started;

  // Trackers: allocated, armed for fast release (freed without a record)
  bit trk_active[int];
  bit trk_armed[int];
  rw_addr_t trk_addr[int];

  // Slots: allocated, and those a transmitter may free after its read
  bit slot_busy[int];
  bit slot_loose[int];
  int slot_trk[int];

  // Filter image, by set and way
  rw_sfway_t filter[int];

  // Most trackers of each kind seen busy at once
  int peak[4];

  function new(rw_tb_ref model, int socket);
    ref_m = model;
    sid = socket;
    allow_bad_row = 1'b0;
    records = 0;
    seq_next = 0;
    seq_started = 1'b0;
    for (int kind = 0; kind < 4; kind++) begin
      peak[kind] = 0;
    end
  endfunction

  // A slot whose data leaves on the link with the free-after-read variant,
  // or whose tracker is armed for fast release, can be freed by hardware
  // without a record, so it may be allocated again.
  function bit frees_on_read(rw_tmsg_t msg);
    return (msg.dst == OQ_LNK_DAT) && (msg.var_ == 2'd0);
  endfunction

  function void release_slots(int trk);
    foreach (slot_trk[slot]) begin
      if (slot_trk[slot] == trk) begin
        slot_loose[slot] = 1'b1;
      end
    end
  endfunction

  function void record(rw_trc_t rec);
    int trk;
    records++;
    trk = int'(rec.trk);

    if (seq_started && longint'(rec.seq) != (seq_next & 64'hFFFF_FFFF)) begin
      ref_m.error($sformatf("s%0d trace: retire number %0d, expected %0d", sid, rec.seq, seq_next));
    end
    seq_started = 1'b1;
    seq_next = longint'(rec.seq) + 1;

    if (rec.bad_row && !allow_bad_row) begin
      ref_m.error(
          $sformatf(
          "s%0d trace: invalid row at index %h, tracker %0d, line %h", sid, rec.tidx, trk, rec.addr
          ));
    end

    // Trackers
    if (rec.trk_alloc) begin
      if (trk_active.exists(trk) && !trk_armed.exists(trk)) begin
        ref_m.error($sformatf("s%0d trace: tracker %0d allocated while in use", sid, trk));
      end
      trk_active[trk] = 1'b1;
      trk_armed.delete(trk);
      trk_addr[trk] = rec.addr;
      count_busy(trk_kind(rec.trk));
    end
    if (rec.trk_free) begin
      if (!trk_active.exists(trk)) begin
        ref_m.error($sformatf("s%0d trace: tracker %0d freed twice", sid, trk));
      end
      trk_active.delete(trk);
      trk_armed.delete(trk);
      trk_addr.delete(trk);
      release_slots(trk);
    end
    if (rec.tent.frel != FREL_NONE && trk_active.exists(trk)) begin
      trk_armed[trk] = 1'b1;
      release_slots(trk);
    end
    if (frees_on_read(rec.tent.msg0) || frees_on_read(rec.tent.msg1)) begin
      release_slots(trk);
    end

    // Slots
    if (rec.slot_alloc) begin
      int slot;
      slot = int'(rec.slot);
      if (slot_busy.exists(slot) && !slot_loose.exists(slot)) begin
        ref_m.error($sformatf("s%0d trace: slot %0d allocated while in use", sid, slot));
      end
      slot_busy[slot] = 1'b1;
      slot_loose.delete(slot);
      slot_trk[slot] = trk;
    end
    if (rec.slot_free) begin
      int slot;
      slot = int'(rec.slot_freed);
      if (!slot_busy.exists(slot)) begin
        ref_m.error($sformatf("s%0d trace: slot %0d freed twice", sid, slot));
      end
      slot_busy.delete(slot);
      slot_loose.delete(slot);
      slot_trk.delete(slot);
    end

    // Filter: the old value of every write must be what was last written
    if (rec.sf_wr) begin
      int key;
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
      filter[key] = rec.sf_new;
    end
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

  function void check_inclusion(rw_addr_t addr, string who);
    if (!covers(addr)) begin
      ref_m.error($sformatf("s%0d filter: line %h held by %s is not in the filter", sid, addr, who
                  ));
    end
  endfunction

  // A victim slot is held by its tracker until the trace frees it or the
  // tracker goes
  function void victim(int slot, int trk);
    if (slot_busy.exists(slot) && !slot_loose.exists(slot)) begin
      ref_m.error($sformatf(
                  "s%0d trace: victim slot %0d of tracker %0d is held by tracker %0d",
                  sid,
                  slot,
                  trk,
                  slot_trk[slot]
                  ));
    end
    slot_busy[slot] = 1'b1;
    slot_loose.delete(slot);
    slot_trk[slot] = trk;
  endfunction

  // Data arriving from the link lands in a slot reserved before the request
  function void check_sink(int slot);
    if (!slot_busy.exists(slot)) begin
      ref_m.error($sformatf("s%0d link data for slot %0d, which is not reserved", sid, slot));
    end
  endfunction

  function void count_busy(rw_kind_e kind);
    int busy;
    busy = 0;
    foreach (trk_active[trk]) begin
      if (trk_kind(rw_trk_t'(trk)) == kind && !trk_armed.exists(trk)) begin
        busy++;
      end
    end
    if (busy > peak[int'(kind)]) begin
      peak[int'(kind)] = busy;
    end
  endfunction

  function int trk_in_use();
    return trk_active.num() - trk_armed.num();
  endfunction

endclass

// =============================================================================
// rw_tb_link.svh
// Link layer model with delay and backpressure
// =============================================================================

class rw_tb_link;

  typedef struct {
    longint            due;
    bit                hdr_vld;
    rw_hflit_t         hdr;
    bit                dat_vld;
    logic [FLIT_W-1:0] dat;
    rw_dtag_t          dtag;
  } entry_t;

  rw_tb_ref ref_m;

  // Knobs
  int delay;
  int backpressure_pct;
  int starve_pct;
  int starve_len;
  int starve_mask;
  int stall_per_mille;
  int stall_len;

  // Whole-link stall window: neither lane of either direction is taken or
  // delivered, and no credit is returned
  int stall_left;

  // Credit holds per receiving socket and VC, and data lanes stalled per
  // transmitting socket, set by the environment
  bit held[N_SOCK][N_VC];
  bit dat_stall[N_SOCK];

  // WriteBacks received and WrGo or Stale sent back by each side, and the
  // largest number that both sides owed at once
  longint wb_in[N_SOCK];
  longint go_out[N_SOCK];
  longint owed_both_max;

  // A link that is down takes every flit and delivers none
  bit down;
  longint discarded;

  // Flits in flight, by transmitting socket
  entry_t pipe[N_SOCK][$];
  bit hdr_rdy[N_SOCK];
  bit dat_rdy[N_SOCK];

  // Credits each bridge holds for its transmit VCs, and returns withheld
  // from it by a hold or a starvation window
  int crd_avail[N_SOCK][N_VC];
  int crd_kept[N_SOCK][N_VC];
  int starve_left[N_SOCK][N_VC];

  // Statistics and measurement stamps
  longint hdr_count[N_SOCK][N_VC];
  longint dat_flits[N_SOCK];
  longint full_flits[N_SOCK];
  longint dat_flit_at[N_SOCK][$];
  longint req_out_at[N_SOCK][rw_addr_t];
  longint rsp_in_at[N_SOCK][rw_addr_t];

  // Slots named by data flits, checked against the trace by the environment
  int flit_slot[N_SOCK][$];

  // Victim slots named by transmitted BackInv headers, with their trackers,
  // checked against the victim slots of the trace
  int victim_slot[N_SOCK][$];
  int victim_trk[N_SOCK][$];

  // Order of data and header at each transmitter: the beat expected next,
  // the slot of the last beat 0, messages whose data has gone ahead of their
  // header, and the state of the header flit in the last cycle
  localparam int DATA_LEAD_MAX = 4;

  bit dat_beat_next[N_SOCK];
  int dat_slot0[N_SOCK];
  int dat_ahead[N_SOCK];
  int dat_ahead_max[N_SOCK];
  bit hdr_was_vld[N_SOCK];
  bit hdr_was_taken[N_SOCK];

  // Header lane held back alone, which drives the data lead to its limit
  int hdr_stall_left[N_SOCK];

  // Faulty peer: messages that the link adds on its own toward a side, and
  // the credits that side returns for them. Those credits belong to the
  // faulty peer, so they are kept from the other bridge. A data message
  // sends its beat 0 first and its header with beat 1 (fault_beat set).
  typedef struct {
    longint   at;
    rw_lhdr_t hdr;
  } fault_t;

  fault_t faults[N_SOCK][$];
  bit fault_beat[N_SOCK];
  int fault_crd[N_SOCK][N_VC];
  longint faults_sent[N_SOCK];

  // Answers that a side owes the faulty peer for its requests and snoops.
  // They are taken off the link at the transmitter, so the other bridge
  // never sees them, and their credits are given back to the side.
  typedef struct {
    rw_lhdr_t ask;
    longint   at;
    bit       hdr_seen;
    bit       err_rsp;
    int       beats;
  } owed_t;

  owed_t owed[N_SOCK][$];
  longint answers[N_SOCK];

  // An ask still unanswered when the link goes down counts as unanswered
  // once it is older than this. A side answers within a few engine passes,
  // or after the line lock when the line is held, which the cases keep
  // shorter.
  localparam int ASK_WAIT = 1000;
  int overdue;

  function new(rw_tb_ref model);
    ref_m            = model;
    delay            = 100;
    backpressure_pct = 0;
    starve_pct       = 0;
    starve_len       = 0;
    starve_mask      = 'hF;
    stall_per_mille  = 0;
    stall_len        = 0;
    stall_left       = 0;
    down             = 1'b0;
    discarded        = 0;
    overdue          = 0;
    owed_both_max    = 0;
    for (int sock = 0; sock < N_SOCK; sock++) begin
      hdr_rdy[sock]        = 1'b1;
      dat_rdy[sock]        = 1'b1;
      dat_flits[sock]      = 0;
      full_flits[sock]     = 0;
      dat_ahead_max[sock]  = 0;
      hdr_stall_left[sock] = 0;
      dat_stall[sock]      = 1'b0;
      wb_in[sock]          = 0;
      faults_sent[sock]    = 0;
      answers[sock]        = 0;
      fault_beat[sock]     = 1'b0;
      go_out[sock]         = 0;
      clear_order(sock);
      for (int vc = 0; vc < N_VC; vc++) begin
        held[sock][vc]        = 1'b0;
        crd_avail[sock][vc]   = capacity(vc);
        crd_kept[sock][vc]    = 0;
        fault_crd[sock][vc]   = 0;
        starve_left[sock][vc] = 0;
        hdr_count[sock][vc]   = 0;
      end
    end
  endfunction

  static function int capacity(int vc);
    case (vc)
      int'(VC_REQ): return LNK_REQ_Q;
      int'(VC_SNP): return LNK_SNP_Q;
      int'(VC_RSP): return LNK_RSP_Q;
      default:      return LNK_DAT_Q;
    endcase
  endfunction

  // The credit field holds one 4-bit count per VC, VC 0 in the low bits
  static function int crd_get(rw_lcrd_t crd, int vc);
    return int'(crd[vc*LCRD_W+:LCRD_W]);
  endfunction

  function bit idle();
    return (pipe[0].size() == 0) && (pipe[1].size() == 0) && (faults[0].size() == 0) &&
        (faults[1].size() == 0);
  endfunction

  function void clear_order(int sock);
    dat_beat_next[sock] = 1'b0;
    dat_slot0[sock]     = -1;
    dat_ahead[sock]     = 0;
    hdr_was_vld[sock]   = 1'b0;
    hdr_was_taken[sock] = 1'b0;
  endfunction

  // Traffic in flight is lost in both directions
  function void go_down();
    down = 1'b1;
    for (int sock = 0; sock < N_SOCK; sock++) begin
      discarded += longint'(pipe[sock].size()) + longint'(faults[sock].size());
      pipe[sock].delete();
      faults[sock].delete();
      foreach (owed[sock][index]) begin
        if (ref_m.now - owed[sock][index].at > longint'(ASK_WAIT)) begin
          $display("[%0d] s%0d link: opcode %0d of the faulty peer on line %h unanswered at the loss",
                   ref_m.now, sock, owed[sock][index].ask.op, owed[sock][index].ask.addr);
          overdue++;
        end
      end
      owed[sock].delete();
      fault_beat[sock] = 1'b0;
      flit_slot[sock].delete();
      clear_order(sock);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit side
  // ---------------------------------------------------------------------------

  function void check_hdr(int sock, rw_hflit_t flit);
    bit [N_VC-1:0] seen;
    int            used;
    seen = '0;
    used = 0;
    for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
      if (flit.hdr[slot].vld) begin
        int vc;
        vc = int'(flit.hdr[slot].vc);
        used++;
        if (seen[vc]) begin
          ref_m.error($sformatf("s%0d link: two headers of VC %0d in one flit", sock, vc));
        end
        seen[vc] = 1'b1;
        hdr_count[sock][vc]++;
        if (crd_avail[sock][vc] <= 0) begin
          ref_m.error(
              $sformatf(
              "s%0d link: %s sent on VC %0d without a credit", sock, flit.hdr[slot].op.name(), vc));
        end else begin
          crd_avail[sock][vc]--;
        end
        if (flit.hdr[slot].op == OP_WR_GO || flit.hdr[slot].op == OP_STALE) begin
          go_out[sock]++;
        end
        if (flit.hdr[slot].op == OP_BACK_INV) begin
          victim_slot[sock].push_back(int'(flit.hdr[slot].slot));
          victim_trk[sock].push_back(int'(flit.hdr[slot].src_trk));
        end
        if (vc == int'(VC_REQ) && !req_out_at[sock].exists(flit.hdr[slot].addr)) begin
          req_out_at[sock][flit.hdr[slot].addr] = ref_m.now;
        end
      end
    end
    if (used == LHDR_SLOTS) begin
      full_flits[sock]++;
    end
  endfunction

  // Rules of the Interface Specification, section Order of Header and Data.
  // A data message counts as ahead from the cycle after its beat 1 is taken
  // until its header is taken.
  function void check_order(int sock, tb_bout_t out, bit take_hdr, bit take_dat);
    int data_hdrs;
    bit new_flit;
    data_hdrs = 0;
    for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
      if (out.lnk_tx_hdr.hdr[slot].vld && out.lnk_tx_hdr.hdr[slot].vc == VC_DAT) begin
        data_hdrs++;
      end
    end
    new_flit = out.lnk_tx_hdr_vld && (!hdr_was_vld[sock] || hdr_was_taken[sock]);
    if (data_hdrs > 1) begin
      ref_m.error($sformatf("s%0d link: %0d data headers in one flit", sock, data_hdrs));
    end
    if (new_flit && dat_ahead[sock] > 0 && data_hdrs == 0) begin
      ref_m.error($sformatf(
                  "s%0d link: header flit without the data header of data sent before it", sock));
    end
    if (take_hdr && data_hdrs > 0) begin
      if (dat_ahead[sock] == 0) begin
        ref_m.error($sformatf("s%0d link: data header taken before its second data flit", sock));
      end else begin
        dat_ahead[sock]--;
      end
    end
    if (take_dat) begin
      if (out.lnk_tx_dtag.beat != dat_beat_next[sock]) begin
        ref_m.error($sformatf(
                    "s%0d link: data beat %0d where beat %0d was due",
                    sock,
                    out.lnk_tx_dtag.beat,
                    dat_beat_next[sock]
                    ));
      end else if (out.lnk_tx_dtag.beat && int'(out.lnk_tx_dtag.slot) != dat_slot0[sock]) begin
        ref_m.error($sformatf(
                    "s%0d link: beat 1 for slot %0d after beat 0 for slot %0d",
                    sock,
                    out.lnk_tx_dtag.slot,
                    dat_slot0[sock]
                    ));
      end
      dat_slot0[sock]     = int'(out.lnk_tx_dtag.slot);
      dat_beat_next[sock] = !out.lnk_tx_dtag.beat;
      if (out.lnk_tx_dtag.beat) begin
        dat_ahead[sock]++;
      end
    end
    if (dat_ahead[sock] > DATA_LEAD_MAX) begin
      ref_m.error($sformatf(
                  "s%0d link: %0d data messages ahead of their headers", sock, dat_ahead[sock]));
    end
    if (dat_ahead[sock] > dat_ahead_max[sock]) begin
      dat_ahead_max[sock] = dat_ahead[sock];
      if (dat_ahead[sock] == DATA_LEAD_MAX) begin
        $display("s%0d link: data lane %0d messages ahead of the header lane at cycle %0d", sock,
                 DATA_LEAD_MAX, ref_m.now);
      end
    end
    hdr_was_vld[sock]   = out.lnk_tx_hdr_vld;
    hdr_was_taken[sock] = take_hdr;
  endfunction

  function void transmit(int sock, tb_bout_t out);
    entry_t entry;
    bit     take_hdr;
    bit     take_dat;

    // The request stamp is taken when the flit is first valid, ready or not
    if (out.lnk_tx_hdr_vld) begin
      for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
        if (out.lnk_tx_hdr.hdr[slot].vld && out.lnk_tx_hdr.hdr[slot].vc == VC_REQ &&
            !req_out_at[sock].exists(
                out.lnk_tx_hdr.hdr[slot].addr
            )) begin
          req_out_at[sock][out.lnk_tx_hdr.hdr[slot].addr] = ref_m.now;
        end
      end
    end

    take_hdr = out.lnk_tx_hdr_vld && hdr_rdy[sock];
    take_dat = out.lnk_tx_dat_vld && dat_rdy[sock];
    if (down) begin
      discarded += longint'(take_hdr || take_dat);
      return;
    end
    check_order(sock, out, take_hdr, take_dat);
    if (take_hdr || take_dat) begin
      entry.due     = ref_m.now + longint'(delay);
      entry.hdr_vld = take_hdr;
      entry.hdr     = out.lnk_tx_hdr;
      entry.dat_vld = take_dat;
      entry.dat     = out.lnk_tx_dat;
      entry.dtag    = out.lnk_tx_dtag;
      if (take_hdr) begin
        check_hdr(sock, out.lnk_tx_hdr);
      end
      if (take_dat) begin
        dat_flits[sock]++;
        dat_flit_at[sock].push_back(ref_m.now);
      end
      take_answers(sock, entry);
      if (entry.hdr_vld || entry.dat_vld) begin
        pipe[sock].push_back(entry);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Faulty peer
  // ---------------------------------------------------------------------------

  // A response header reaches the side in the first flit from the given
  // cycle on that has a free slot and no header of its VC. A data message
  // writes the slot named in its header and waits until no flit is in
  // flight toward the side, so that it keeps the order of both lanes.
  function void inject(int sock, longint at, rw_lhdr_t hdr);
    fault_t entry;
    entry.at  = at;
    entry.hdr = hdr;
    faults[sock].push_back(entry);
  endfunction

  function bit idle_toward(int sock);
    return faults[sock].size() == 0;
  endfunction

  function bit fault_due(int sock);
    return faults[sock].size() > 0 && faults[sock][0].at <= ref_m.now && stall_left == 0;
  endfunction

  // Returns the slot of the flit that can take a header of the VC, or -1
  static function int spare_slot(rw_hflit_t flit, rw_vc_e vc);
    int spare;
    spare = -1;
    for (int slot = LHDR_SLOTS - 1; slot >= 0; slot--) begin
      if (!flit.hdr[slot].vld) begin
        spare = slot;
      end else if (flit.hdr[slot].vc == vc) begin
        return -1;
      end
    end
    return spare;
  endfunction

  function void add_header(int sock, ref rw_hflit_t flit, input int spare);
    fault_t entry;
    entry           = faults[sock].pop_front();
    flit.hdr[spare] = entry.hdr;
    fault_crd[(sock == 0) ? 1 : 0][int'(entry.hdr.vc)]++;
    faults_sent[sock]++;
  endfunction

  function bit add_fault(int sock, bit have, ref rw_hflit_t flit, ref tb_bin_t in);
    rw_lhdr_t hdr;
    int       src;
    int       spare;
    if (!fault_due(sock)) begin
      return 1'b0;
    end
    hdr   = faults[sock][0].hdr;
    src   = (sock == 0) ? 1 : 0;
    spare = spare_slot(flit, hdr.vc);
    if (hdr.vc != VC_DAT) begin
      if (spare < 0) begin
        return 1'b0;
      end
      add_header(sock, flit, spare);
      return 1'b1;
    end

    // Data lane: beat 0 alone, then beat 1 with the header
    if (have || (!fault_beat[sock] && pipe[src].size() > 0)) begin
      return 1'b0;
    end
    in.lnk_rx_dat_vld     = 1'b1;
    in.lnk_rx_dat         = {8{32'hFA17_0000 | 32'(hdr.dst_trk)}};
    in.lnk_rx_dtag.slot   = hdr.slot;
    in.lnk_rx_dtag.beat   = fault_beat[sock];
    in.lnk_rx_dtag.poison = 1'b0;
    if (!fault_beat[sock]) begin
      fault_beat[sock] = 1'b1;
      return 1'b0;
    end
    fault_beat[sock] = 1'b0;
    add_header(sock, flit, spare);
    return 1'b1;
  endfunction

  // A new request or snoop of the faulty peer, which the side must answer
  function void inject_ask(int sock, longint at, rw_lhdr_t hdr);
    owed_t entry;
    entry.ask      = hdr;
    entry.at       = at;
    entry.hdr_seen = 1'b0;
    entry.err_rsp  = 1'b0;
    entry.beats    = 0;
    owed[sock].push_back(entry);
    inject(sock, at, hdr);
  endfunction

  function int answers_open();
    return owed[0].size() + owed[1].size() + overdue;
  endfunction

  // Error completions of the Microarchitecture Specification, section 4.4:
  // a request gets CompData with two zero beats that carry poison, and a
  // snoop gets SnpRsp in state I. A request keyed on the state of its
  // line's holder takes the row of that state, which may complete it with
  // ErrRsp instead. An answer is matched on its line and on the faulty
  // peer's tracker, and its beats on the slot the ask named.
  function void take_answers(int sock, ref entry_t entry);
    for (int index = 0; index < owed[sock].size(); index++) begin
      rw_lhdr_t ask;
      bit       data;
      ask  = owed[sock][index].ask;
      data = (ask.vc == VC_REQ) && !owed[sock][index].err_rsp;

      // Header
      for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
        rw_lhdr_t hdr;
        hdr = entry.hdr.hdr[slot];
        if (!entry.hdr_vld || !hdr.vld || hdr.vc == VC_REQ || hdr.vc == VC_SNP ||
            hdr.addr != ask.addr || hdr.dst_trk != ask.src_trk || owed[sock][index].hdr_seen) begin
          continue;
        end
        $display("[%0d] s%0d link: answer %s to the faulty peer's %0d on line %h", ref_m.now, sock,
                 hdr.op.name(), ask.op, ask.addr);
        if (ask.vc == VC_REQ && hdr.op == OP_ERR_RSP && hdr.vc == VC_RSP && owed[sock][index].beats == 0) begin
          owed[sock][index].err_rsp = 1'b1;
          data                      = 1'b0;
        end
        if (data && (hdr.op != OP_COMP_DATA || hdr.vc != VC_DAT || !hdr.poison)) begin
          ref_m.error($sformatf(
                      "s%0d link: %s (VC %0d, poison %0b) for a request of opcode %0d, expected poisoned CompData or ErrRsp",
                      sock,
                      hdr.op.name(),
                      hdr.vc,
                      hdr.poison,
                      ask.op
                      ));
        end
        if (ask.vc == VC_SNP && (hdr.op != OP_SNP_RSP || hdr.vc != VC_RSP || hdr.cst != CST_I)) begin
          ref_m.error($sformatf(
                      "s%0d link: %s (VC %0d, state %s) for a snoop of opcode %0d, expected SnpRsp I",
                      sock,
                      hdr.op.name(),
                      hdr.vc,
                      hdr.cst.name(),
                      ask.op
                      ));
        end
        owed[sock][index].hdr_seen = 1'b1;
        crd_kept[sock][int'(hdr.vc)]++;
        entry.hdr.hdr[slot] = '0;
      end

      // Data beats
      if (data && entry.dat_vld && entry.dtag.slot == ask.slot && owed[sock][index].beats < 2) begin
        if (!entry.dtag.poison || entry.dat != '0) begin
          ref_m.error($sformatf(
                      "s%0d link: beat %0d of the answer to the faulty peer's request, poison %0b, data %s",
                      sock,
                      entry.dtag.beat,
                      entry.dtag.poison,
                      (entry.dat == '0) ? "zero" : "not zero"
                      ));
        end
        owed[sock][index].beats++;
        entry.dat_vld = 1'b0;
      end

      if (owed[sock][index].hdr_seen && (!data || owed[sock][index].beats == 2)) begin
        answers[sock]++;
        owed[sock].delete(index);
        index--;
      end
    end

    // A flit left with no header still carries its credits
    if (entry.hdr_vld) begin
      bit any;
      any = 1'b0;
      for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
        any |= entry.hdr.hdr[slot].vld;
      end
      entry.hdr_vld = any || (entry.hdr.crd != '0);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Receive side
  // ---------------------------------------------------------------------------

  // Credits for the receiving bridge ride in the flits it receives. A hold
  // keeps them back and gives them out again once it ends.
  function void deliver(int sock, ref tb_bin_t in);
    int        src;
    bit        have;
    bit        sent;
    rw_hflit_t flit;
    src               = (sock == 0) ? 1 : 0;
    have              = (pipe[src].size() > 0) && (pipe[src][0].due <= ref_m.now) &&
        (stall_left == 0);
    flit              = '0;
    sent              = 1'b0;
    in.lnk_rx_hdr_vld = 1'b0;
    in.lnk_rx_dat_vld = 1'b0;
    in.lnk_rx_dat     = '0;
    in.lnk_rx_dtag    = '0;
    if (down) begin
      in.lnk_rx_hdr_vld = 1'b0;
      in.lnk_rx_hdr     = '0;
      return;
    end
    if (have) begin
      entry_t entry;
      entry = pipe[src].pop_front();
      if (entry.hdr_vld) begin
        flit = entry.hdr;
        sent = 1'b1;
      end
      in.lnk_rx_dat_vld = entry.dat_vld;
      in.lnk_rx_dat     = entry.dat;
      in.lnk_rx_dtag    = entry.dtag;
      if (entry.dat_vld) begin
        flit_slot[sock].push_back(int'(entry.dtag.slot));
      end
      if (entry.hdr_vld) begin
        for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
          if (flit.hdr[slot].vld && flit.hdr[slot].op == OP_WRITE_BACK) begin
            wb_in[sock]++;
          end
          if (flit.hdr[slot].vld && flit.hdr[slot].vc != VC_REQ && !rsp_in_at[sock].exists(
                  flit.hdr[slot].addr
              )) begin
            rsp_in_at[sock][flit.hdr[slot].addr] = ref_m.now;
          end
        end
      end
    end

    if (add_fault(sock, have, flit, in)) begin
      sent = 1'b1;
    end

    for (int vc = 0; vc < N_VC; vc++) begin
      int count;
      int give;
      int own;
      count = crd_get(flit.crd, vc);
      own   = (count < fault_crd[sock][vc]) ? count : fault_crd[sock][vc];
      fault_crd[sock][vc] -= own;
      count += crd_kept[sock][vc] - own;
      if (starve_left[sock][vc] > 0) begin
        starve_left[sock][vc]--;
      end else if (starve_pct > 0 && starve_mask[vc] && chance(starve_pct)) begin
        starve_left[sock][vc] = int'(urand_range(1, starve_len));
      end
      give = (held[sock][vc] || starve_left[sock][vc] > 0 || stall_left > 0) ? 0 : count;
      if (give > (1 << LCRD_W) - 1) begin
        give = (1 << LCRD_W) - 1;
      end
      crd_kept[sock][vc]          = count - give;
      flit.crd[vc*LCRD_W+:LCRD_W] = LCRD_W'(give);
      crd_avail[sock][vc] += give;
    end

    // An idle header lane carries every bit set, which the bridge must ignore
    in.lnk_rx_hdr_vld = sent || (flit.crd != '0);
    in.lnk_rx_hdr     = in.lnk_rx_hdr_vld ? flit : '1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  function void step(tb_bout_t out[N_SOCK], ref tb_bin_t in[N_SOCK]);
    for (int sock = 0; sock < N_SOCK; sock++) begin
      transmit(sock, out[sock]);
    end
    if (stall_left > 0) begin
      stall_left--;
    end else if (stall_per_mille > 0 && chance_per_mille(stall_per_mille)) begin
      stall_left = int'(urand_range(stall_len / 2, stall_len));
    end
    for (int sock = 0; sock < N_SOCK; sock++) begin
      deliver(sock, in[sock]);
      hdr_rdy[sock] = !chance(backpressure_pct) && stall_left == 0;
      dat_rdy[sock] = !chance(backpressure_pct) && !dat_stall[sock] && stall_left == 0;
      // With backpressure on, the header lane is also held alone for windows
      // long enough for the data lane to reach its largest lead
      if (hdr_stall_left[sock] > 0) begin
        hdr_stall_left[sock]--;
        hdr_rdy[sock] = 1'b0;
      end else if (backpressure_pct > 0 && chance(1)) begin
        hdr_stall_left[sock] = int'(urand_range(8, 32));
      end
      in[sock].lnk_tx_hdr_rdy = hdr_rdy[sock];
      in[sock].lnk_tx_dat_rdy = dat_rdy[sock];
    end
    owe_update();
  endfunction

  function void owe_update();
    longint owed0;
    longint owed1;
    owed0 = wb_in[0] - go_out[0];
    owed1 = wb_in[1] - go_out[1];
    if (owed0 < owed1 && owed0 > owed_both_max) begin
      owed_both_max = owed0;
    end else if (owed1 <= owed0 && owed1 > owed_both_max) begin
      owed_both_max = owed1;
    end
  endfunction

endclass

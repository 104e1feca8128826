// =============================================================================
// rw_lnk_tb.sv
// Unit testbench of the VC arbiter and link interface
// =============================================================================

module rw_lnk_tb
  import rw_cfg_pkg::*;
  import rw_pkg::*;
;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int N_VC = 4;
  localparam int RESET_CYCLES = 3;
  localparam int DRAIN_CYCLES = 20000;
  localparam int MAX_CYCLES = 400000;
  localparam logic [LSLOT_W-1:0] BLANK = '1;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------

  logic                   clk;
  logic                   rst_n;
  logic                   peer_lost;

  logic      [  N_VC-1:0] oq_vld;
  rw_omsg_t  [  N_VC-1:0] oq_msg;
  logic      [  N_VC-1:0] oq_afull;
  logic                   crd_vld;
  rw_lcrd_t               crd;
  logic      [  N_VC-1:0] pk_vld;
  rw_omsg_t  [  N_VC-1:0] pk_msg;
  logic                   pk_rdy;

  logic                   tx_hdr_vld;
  rw_hflit_t              tx_hdr;
  logic                   tx_hdr_rdy;
  logic                   tx_dat_vld;
  logic      [FLIT_W-1:0] tx_dat;
  rw_dtag_t               tx_dtag;
  logic                   tx_dat_rdy;
  logic                   rx_hdr_vld;
  rw_hflit_t              rx_hdr;
  logic                   rx_dat_vld;
  logic      [FLIT_W-1:0] rx_dat;
  rw_dtag_t               rx_dtag;

  logic      [  N_VC-1:0] ev_vld;
  rw_evt_t   [  N_VC-1:0] ev;
  logic      [  N_VC-1:0] ev_pop;
  logic      [       1:0] arr_vld;
  rw_trk_t   [       1:0] arr_trk;
  logic                   rel_vld;
  rw_rel_t                rel;
  logic                   rel_pop;

  logic                   dbw_vld;
  rw_slot_t               dbw_slot;
  logic                   dbw_beat;
  rw_beat_t               dbw_data;
  logic                   dbr_vld;
  rw_slot_t               dbr_slot;
  logic                   dbr_beat;
  logic                   dbr_gnt;
  rw_beat_t               dbr_data;
  logic                   dbr_free_vld;
  rw_slot_t               dbr_free_id;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rw_vca u_vca (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_peer_lost(peer_lost),
    .i_oq_vld   (oq_vld),
    .i_oq_msg   (oq_msg),
    .o_oq_afull (oq_afull),
    .i_crd_vld  (crd_vld),
    .i_crd      (crd),
    .o_pk_vld   (pk_vld),
    .o_pk_msg   (pk_msg),
    .i_pk_rdy   (pk_rdy)
  );

  rw_lnk_if u_lnk (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_peer_lost   (peer_lost),
    .o_tx_hdr_vld  (tx_hdr_vld),
    .o_tx_hdr      (tx_hdr),
    .i_tx_hdr_rdy  (tx_hdr_rdy),
    .o_tx_dat_vld  (tx_dat_vld),
    .o_tx_dat      (tx_dat),
    .o_tx_dtag     (tx_dtag),
    .i_tx_dat_rdy  (tx_dat_rdy),
    .i_rx_hdr_vld  (rx_hdr_vld),
    .i_rx_hdr      (rx_hdr),
    .i_rx_dat_vld  (rx_dat_vld),
    .i_rx_dat      (rx_dat),
    .i_rx_dtag     (rx_dtag),
    .i_pk_vld      (pk_vld),
    .i_pk_msg      (pk_msg),
    .o_pk_rdy      (pk_rdy),
    .o_crd_vld     (crd_vld),
    .o_crd         (crd),
    .o_req_vld     (ev_vld[VC_REQ]),
    .o_req_evt     (ev[VC_REQ]),
    .i_req_pop     (ev_pop[VC_REQ]),
    .o_snp_vld     (ev_vld[VC_SNP]),
    .o_snp_evt     (ev[VC_SNP]),
    .i_snp_pop     (ev_pop[VC_SNP]),
    .o_rsp_vld     (ev_vld[VC_RSP]),
    .o_rsp_evt     (ev[VC_RSP]),
    .i_rsp_pop     (ev_pop[VC_RSP]),
    .o_dat_vld     (ev_vld[VC_DAT]),
    .o_dat_evt     (ev[VC_DAT]),
    .i_dat_pop     (ev_pop[VC_DAT]),
    .o_arr_vld     (arr_vld),
    .o_arr_trk     (arr_trk),
    .o_rel_vld     (rel_vld),
    .o_rel         (rel),
    .i_rel_pop     (rel_pop),
    .o_dbw_vld     (dbw_vld),
    .o_dbw_slot    (dbw_slot),
    .o_dbw_beat    (dbw_beat),
    .o_dbw_data    (dbw_data),
    .o_dbr_vld     (dbr_vld),
    .o_dbr_slot    (dbr_slot),
    .o_dbr_beat    (dbr_beat),
    .i_dbr_gnt     (dbr_gnt),
    .i_dbr_data    (dbr_data),
    .o_dbr_free_vld(dbr_free_vld),
    .o_dbr_free_id (dbr_free_id)
  );

  // Link looped back through one register stage, so the bridge is its own
  // peer and its receive credits come back to its own arbiter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_hdr_vld <= 1'b0;
      rx_dat_vld <= 1'b0;
    end else begin
      rx_hdr_vld <= tx_hdr_vld && tx_hdr_rdy;
      rx_dat_vld <= tx_dat_vld && tx_dat_rdy;
    end
    rx_hdr  <= tx_hdr;
    rx_dat  <= tx_dat;
    rx_dtag <= tx_dtag;
  end

  // ---------------------------------------------------------------------------
  // Test control
  // ---------------------------------------------------------------------------

  string test_name;
  int    seed;
  int    cycle;
  int    errors;

  // Traffic shape, set per test
  int    push_pct    [N_VC];
  int    pop_pct;
  int    rel_pop_pct;
  int    hdr_rdy_pct;
  int    dat_rdy_pct;
  int    gnt_pct;
  int    rel_pct;
  // Stall windows per side (engine, release pops, link), chance per
  // thousand cycles and longest length
  int    stall_pm    [   3];
  int    stall_len   [   3];
  logic  pushing;
  logic  draining;
  logic  lost_mode;

  function automatic int rand_int(int lo, int hi);
    rand_int = lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic logic chance(int pct);
    chance = (int'($urandom % 100) < pct);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s seed=%0d cycle=%0d %s", test_name, seed, cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // Model functions take whole messages and VC numbers and read only part
  /* verilator lint_off UNUSEDSIGNAL */

  typedef struct {
    rw_omsg_t msg;
    int       dat_before;
    int       sent_cycle;
    rw_beat_t beat[2];
  } ent_t;

  // Messages of each VC in push order, with the next one to be sent on the
  // link, to arrive, and to be popped by the engine
  ent_t     vc_ent     [  N_VC] [$];
  int       sent_n     [  N_VC];
  int       arr_n      [     2];
  int       pop_n      [  N_VC];
  int       dat_pushed;

  // Slots: the sender's, read by the transmitter, and the receiver's,
  // written by the receiver
  logic     lslot_used [N_SLOT];
  logic     lslot_wait [N_SLOT];
  rw_beat_t tx_mem     [N_SLOT] [2];
  logic     rslot_used [N_SLOT];
  rw_beat_t rx_mem     [N_SLOT] [2];

  // Releases by tracker, with the VC and index of their message
  logic     rel_out    [ N_TRK];
  int       rel_vc     [ N_TRK];
  int       rel_idx    [ N_TRK];
  int       rel_left;

  logic     rd_pend;
  rw_slot_t rd_slot;
  logic     rd_beat;

  // The engine reads the data of a message a few cycles after taking its
  // header, and the receiver's write may trail the header by two cycles
  typedef struct {
    int       due;
    int       idx;
    rw_omsg_t msg;
  } dchk_t;

  localparam int DATA_READ_DELAY = 3;
  dchk_t dchk_q            [   $];

  // Reset requested by a sequence, applied by the driver
  int    reset_left;
  logic  first_after_reset;

  // Coverage of the corners a test claims to reach
  logic  seen_afull        [N_VC];
  logic  seen_no_crd       [N_VC];
  logic  seen_rel_full     [   2];
  logic  seen_snp_held;
  logic  seen_three;
  logic  seen_keep         [   2];

  task automatic model_reset();
    for (int vc = 0; vc < N_VC; vc++) begin
      vc_ent[vc].delete();
      sent_n[vc] = 0;
      pop_n[vc]  = 0;
    end
    arr_n      = '{0, 0};
    dat_pushed = 0;
    for (int slot = 0; slot < N_SLOT; slot++) begin
      lslot_used[slot] = 1'b0;
      lslot_wait[slot] = 1'b0;
      rslot_used[slot] = 1'b0;
    end
    for (int trk = 0; trk < N_TRK; trk++) begin
      rel_out[trk] = 1'b0;
    end
    rel_left = 0;
    rd_pend  = 1'b0;
    dchk_q.delete();
  endtask

  function automatic rw_lhdr_t link_hdr(int vc, rw_omsg_t msg);
    link_hdr         = '0;
    link_hdr.vld     = 1'b1;
    link_hdr.vc      = rw_vc_e'(vc);
    link_hdr.op      = msg.op;
    link_hdr.addr    = msg.addr;
    link_hdr.src_trk = msg.src_trk;
    link_hdr.dst_trk = msg.dst_trk;
    link_hdr.slot    = msg.rslot;
    link_hdr.cst     = msg.cst;
    link_hdr.dirty   = msg.dirty;
    link_hdr.poison  = msg.poison;
    link_hdr.nh      = msg.nh;
  endfunction

  // Event codes of the interface specification, section 4.2, by VC, opcode
  // and the kind of the receiving tracker
  function automatic rw_ecode_e exp_code(int vc, rw_omsg_t msg);
    rw_kind_e  kind;
    rw_ecode_e own_err;
    kind    = trk_kind(rw_trk_t'(msg.dst_trk));
    own_err = (kind == KIND_OTRK || kind == KIND_SNP_IN) ? EV_H_L_ERR : EV_A_F_ERR;
    case (vc)
      int'(VC_REQ): begin
        case (msg.op)
          OP_RD_SHARED:    exp_code = msg.nh ? EV_A_L_RDS_NH : EV_A_L_RDS;
          OP_RD_UNIQUE:    exp_code = msg.nh ? EV_A_L_RDU_NH : EV_A_L_RDU;
          OP_CLEAN_UNIQUE: exp_code = EV_A_L_CLU;
          OP_WRITE_BACK:   exp_code = EV_A_L_WB;
          OP_EVICT:        exp_code = EV_A_L_EVICT;
          default:         exp_code = EV_A_F_ERR;
        endcase
      end
      int'(VC_SNP): begin
        case (msg.op)
          OP_SNP_SHARED: exp_code = EV_H_L_SNPS;
          OP_SNP_UNIQUE: exp_code = EV_H_L_SNPU;
          OP_BACK_INV:   exp_code = EV_H_L_BINV;
          default:       exp_code = EV_H_L_ERR;
        endcase
      end
      int'(VC_RSP): begin
        exp_code = own_err;
        if (kind == KIND_OTRK) begin
          case (msg.op)
            OP_COMP:        exp_code = EV_H_L_COMP;
            OP_WR_GO:       exp_code = EV_H_L_WRGO;
            OP_OWNED_LOCAL: exp_code = EV_H_L_OWNED;
            OP_STALE:       exp_code = EV_H_L_STALE;
            default:        exp_code = EV_H_L_ERR;
          endcase
        end else if ((kind == KIND_ITRK || kind == KIND_SNP_OUT) && msg.op == OP_SNP_RSP) begin
          exp_code = EV_A_L_SNPRSP;
        end
      end
      default: begin
        exp_code = own_err;
        if (msg.op == OP_COMP_DATA && kind == KIND_OTRK) begin
          exp_code = EV_H_L_COMPDATA;
        end else if (msg.op == OP_SNP_RSP_DATA && (kind == KIND_ITRK || kind == KIND_SNP_OUT)) begin
          exp_code = EV_A_L_SNPRSPDATA;
        end else if (msg.op == OP_WR_DATA && kind == KIND_ITRK) begin
          exp_code = EV_A_L_WRDATA;
        end
      end
    endcase
  endfunction

  function automatic rw_evt_t exp_evt(int vc, rw_omsg_t msg);
    exp_evt           = '0;
    exp_evt.code      = exp_code(vc, msg);
    exp_evt.addr      = msg.addr;
    exp_evt.peer_trk  = msg.src_trk;
    exp_evt.peer_slot = msg.rslot;
    exp_evt.cst       = msg.cst;
    exp_evt.dirty     = msg.dirty;
    exp_evt.poison    = msg.poison;
    exp_evt.nh        = msg.nh;
    if (vc == int'(VC_RSP) || vc == int'(VC_DAT)) begin
      exp_evt.trk_vld = 1'b1;
      exp_evt.trk     = rw_trk_t'(msg.dst_trk);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic int free_index(logic used[N_SLOT], int limit);
    int tries;
    int idx;
    free_index = -1;
    for (tries = 0; tries < 8; tries++) begin
      idx = rand_int(0, limit - 1);
      if (!used[idx]) begin
        return idx;
      end
    end
  endfunction

  function automatic int free_trk();
    int idx;
    free_trk = -1;
    for (int tries = 0; tries < 8; tries++) begin
      idx = rand_int(0, N_TRK - 1);
      if (!rel_out[idx]) begin
        return idx;
      end
    end
  endfunction

  // Tracker of a kind that can receive the opcode
  function automatic int trk_of(rw_kind_e kind);
    case (kind)
      KIND_OTRK:    trk_of = rand_int(OTRK_BASE, ITRK_BASE - 1);
      KIND_ITRK:    trk_of = rand_int(ITRK_BASE, SNP_OUT_BASE - 1);
      KIND_SNP_OUT: trk_of = rand_int(SNP_OUT_BASE, SNP_IN_BASE - 1);
      default:      trk_of = rand_int(SNP_IN_BASE, N_TRK - 1);
    endcase
  endfunction

  // Builds one message with the fields the engine sets on the VC. Returns 0
  // when no slot or tracker is free for it.
  function automatic logic make_msg(int vc, output ent_t ent);
    rw_omsg_t msg;
    int       pick;
    int       lslot;
    int       rslot;
    int       trk;

    msg         = '0;
    msg.dst     = rw_oq_e'(int'(OQ_LNK_REQ) + vc);
    msg.addr    = rw_addr_t'({$urandom, $urandom});
    msg.cst     = rw_cst_e'(rand_int(0, 4));
    msg.dirty   = chance(30);
    msg.poison  = chance(5);
    msg.src_trk = LTRK_W'($urandom);
    msg.rslot   = LSLOT_W'($urandom);
    ent.beat[0] = '0;
    ent.beat[1] = '0;

    case (vc)
      int'(VC_REQ): begin
        pick = rand_int(0, 5);
        msg.op = (pick == 0) ? OP_RD_SHARED : (pick == 1) ? OP_RD_UNIQUE :
                 (pick == 2) ? OP_CLEAN_UNIQUE : (pick == 3) ? OP_WRITE_BACK :
                 (pick == 4) ? OP_EVICT : OP_COMP;
        msg.nh = chance(20);
      end
      int'(VC_SNP): begin
        pick = rand_int(0, 3);
        msg.op = (pick == 0) ? OP_SNP_SHARED : (pick == 1) ? OP_SNP_UNIQUE :
                 (pick == 2) ? OP_BACK_INV : OP_SNP_FWD_SHARED;
      end
      int'(VC_RSP): begin
        pick = rand_int(0, 7);
        msg.op      = (pick < 2) ? OP_COMP : (pick == 2) ? OP_WR_GO : (pick == 3) ? OP_OWNED_LOCAL :
                      (pick == 4) ? OP_STALE : (pick == 5) ? OP_ERR_RSP : OP_SNP_RSP;
        msg.dst_trk = LTRK_W'(trk_of(rw_kind_e'(rand_int(0, 3))));
      end
      default: begin
        pick        = rand_int(0, 3);
        msg.op      = (pick < 2) ? OP_COMP_DATA : (pick == 2) ? OP_SNP_RSP_DATA : OP_WR_DATA;
        msg.dst_trk = LTRK_W'(trk_of(rw_kind_e'(rand_int(0, 3))));
        rslot       = free_index(rslot_used, N_SLOT);
        if (rslot < 0) begin
          return 1'b0;
        end
        msg.rslot   = LSLOT_W'(rslot);
        msg.dat_vld = 1'b1;
        if (chance(5)) begin
          msg.lslot = rw_slot_t'(BLANK);
        end else begin
          lslot = free_index(lslot_used, N_SLOT);
          if (lslot < 0) begin
            return 1'b0;
          end
          msg.lslot      = rw_slot_t'(lslot);
          msg.free_after = chance(70);
          ent.beat[0]    = {8{$urandom}};
          ent.beat[1]    = {8{$urandom}};
        end
      end
    endcase

    if ((vc == int'(VC_RSP) || vc == int'(VC_DAT)) && chance(rel_pct)) begin
      trk = free_trk();
      if (trk >= 0) begin
        msg.rel_vld   = 1'b1;
        msg.rel_trk   = rw_trk_t'(trk);
        msg.park_vld  = chance(50);
        msg.park_node = rw_node_t'($urandom);
        msg.park_id   = rw_fid_t'($urandom);
        msg.rel_keep  = chance(30);
      end
    end
    ent.msg        = msg;
    ent.dat_before = 0;
    ent.sent_cycle = -1;
    make_msg       = 1'b1;
  endfunction

  // Claims the slots and tracker of a pushed message
  task automatic model_push(int vc, ent_t ent);
    rw_omsg_t msg;
    msg = ent.msg;
    if (vc == int'(VC_DAT)) begin
      rslot_used[int'(msg.rslot)] = 1'b1;
      if (msg.lslot != rw_slot_t'(BLANK)) begin
        lslot_used[msg.lslot] = 1'b1;
        lslot_wait[msg.lslot] = msg.free_after;
        tx_mem[msg.lslot][0]  = ent.beat[0];
        tx_mem[msg.lslot][1]  = ent.beat[1];
      end
    end
    if (msg.rel_vld) begin
      rel_out[msg.rel_trk] = 1'b1;
      rel_vc[msg.rel_trk]  = vc;
      rel_idx[msg.rel_trk] = vc_ent[vc].size();
      rel_left++;
    end
    vc_ent[vc].push_back(ent);
  endtask

  // Stall windows hold a whole side still for a while
  int stall_ev_r;
  int stall_rel_r;
  int stall_hdr_r;
  int stall_dat_r;

  function automatic int next_stall(int left, int side);
    if (left > 0) begin
      next_stall = left - 1;
    end else if (int'($urandom % 1000) < stall_pm[side]) begin
      next_stall = rand_int(1, stall_len[side]);
    end else begin
      next_stall = 0;
    end
  endfunction

  // Inputs of the coming cycle, driven at the falling edge
  task automatic drive();
    ent_t            ent;
    logic [N_VC-1:0] push;

    if (reset_left > 0) begin
      rst_n = 1'b0;
      model_reset();
      reset_left--;
      first_after_reset = 1'b1;
    end else begin
      rst_n = 1'b1;
    end

    stall_ev_r  = next_stall(stall_ev_r, 0);
    stall_rel_r = next_stall(stall_rel_r, 1);
    stall_hdr_r = next_stall(stall_hdr_r, 2);
    stall_dat_r = next_stall(stall_dat_r, 2);

    tx_hdr_rdy  = draining || ((stall_hdr_r == 0) && chance(hdr_rdy_pct));
    tx_dat_rdy  = draining || ((stall_dat_r == 0) && chance(dat_rdy_pct));
    dbr_gnt     = chance(gnt_pct);
    dbr_data    = rd_pend ? tx_mem[rd_slot][rd_beat] : {8{$urandom}};
    for (int vc = 0; vc < N_VC; vc++) begin
      ev_pop[vc] = ev_vld[vc] && (draining || ((stall_ev_r == 0) && chance(pop_pct)));
    end
    rel_pop = rel_vld && (draining || ((stall_rel_r == 0) && chance(rel_pop_pct)));

    // Data is pushed ahead of a snoop of the same cycle, so the snoop counts it
    push    = '0;
    oq_vld  = '0;
    for (int step = 0; step < N_VC; step++) begin
      int vc;
      vc         = (step == 0) ? int'(VC_DAT) : step - 1;
      oq_msg[vc] = '0;
      if (rst_n && pushing && !oq_afull[vc] && (first_after_reset || chance(push_pct[vc]))) begin
        if (make_msg(vc, ent)) begin
          if (vc == int'(VC_DAT)) begin
            dat_pushed++;
          end
          ent.dat_before = dat_pushed;
          model_push(vc, ent);
          oq_msg[vc] = ent.msg;
          push[vc]   = 1'b1;
        end
      end
    end
    oq_vld = push;
    if (rst_n) begin
      first_after_reset = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks at the rising edge, on the values of the cycle that ends
  // ---------------------------------------------------------------------------

  // Slot that the placement table of the microarchitecture specification,
  // section 8.2, gives each VC of a flit
  function automatic int exp_slot(int vc, logic [N_VC-1:0] in_flit);
    case (vc)
      int'(VC_DAT): exp_slot = 0;
      int'(VC_SNP): exp_slot = 1;
      int'(VC_RSP): exp_slot = 2;
      default:      exp_slot = !in_flit[VC_DAT] ? 0 : !in_flit[VC_SNP] ? 1 : 2;
    endcase
  endfunction

  task automatic check_flit();
    logic     [N_VC-1:0] in_flit;
    int                  dat_sent_before;
    rw_lhdr_t            want;

    in_flit         = '0;
    dat_sent_before = sent_n[VC_DAT];
    for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
      if (tx_hdr.hdr[slot].vld) begin
        in_flit[tx_hdr.hdr[slot].vc] = 1'b1;
      end
    end
    if (in_flit == '1) begin
      fail("flit with four headers");
    end
    seen_three = seen_three || ($countones(in_flit) == 3);

    for (int slot = 0; slot < LHDR_SLOTS; slot++) begin
      int vc;
      if (!tx_hdr.hdr[slot].vld) begin
        continue;
      end
      vc = int'(tx_hdr.hdr[slot].vc);
      if (slot != exp_slot(vc, in_flit)) begin
        fail($sformatf("VC %0d placed in slot %0d", vc, slot));
      end
      if (sent_n[vc] >= vc_ent[vc].size()) begin
        fail($sformatf("VC %0d header sent that was never pushed", vc));
        continue;
      end
      want = link_hdr(vc, vc_ent[vc][sent_n[vc]].msg);
      if (tx_hdr.hdr[slot] != want) begin
        fail($sformatf(
             "VC %0d header %0d: expected %h, seen %h", vc, sent_n[vc], want, tx_hdr.hdr[slot]));
      end
      if (vc == int'(VC_SNP) && vc_ent[vc][sent_n[vc]].dat_before > dat_sent_before) begin
        fail($sformatf("snoop %0d sent ahead of the data header pushed before it", sent_n[vc]));
      end
      vc_ent[vc][sent_n[vc]].sent_cycle = cycle;
      sent_n[vc]++;
    end
  endtask

  task automatic check_event(int vc);
    rw_evt_t  want;
    rw_omsg_t msg;
    if (pop_n[vc] >= sent_n[vc]) begin
      fail($sformatf("VC %0d event popped that was never sent", vc));
      return;
    end
    msg  = vc_ent[vc][pop_n[vc]].msg;
    want = exp_evt(vc, msg);
    if (ev[vc] != want) begin
      fail($sformatf("VC %0d event %0d: expected %h, seen %h", vc, pop_n[vc], want, ev[vc]));
    end
    if (vc == int'(VC_DAT)) begin
      dchk_q.push_back('{due: cycle + DATA_READ_DELAY, idx: pop_n[vc], msg: msg});
    end
    pop_n[vc]++;
  endtask

  task automatic check_data(dchk_t chk);
    rw_omsg_t msg;
    msg = chk.msg;
    for (int beat = 0; beat < 2; beat++) begin
      if (rx_mem[int'(msg.rslot)][beat] != vc_ent[VC_DAT][chk.idx].beat[beat]) begin
        fail($sformatf("data %0d beat %0d in slot %0d differs", chk.idx, beat, msg.rslot));
      end
    end
    rslot_used[int'(msg.rslot)] = 1'b0;
    if (msg.lslot != rw_slot_t'(BLANK) && !msg.free_after) begin
      lslot_used[msg.lslot] = 1'b0;
    end
  endtask

  task automatic check_rel();
    int       vc;
    int       idx;
    rw_omsg_t msg;
    if (!rel_out[rel.trk]) begin
      fail($sformatf("release of tracker %0d that no message carries", rel.trk));
      return;
    end
    vc  = rel_vc[rel.trk];
    idx = rel_idx[rel.trk];
    msg = vc_ent[vc][idx].msg;
    if (!lost_mode && (vc_ent[vc][idx].sent_cycle < 0 || vc_ent[vc][idx].sent_cycle >= cycle)) begin
      fail($sformatf("release of tracker %0d before its header was taken", rel.trk));
    end
    if (rel.park_vld != msg.park_vld || rel.park_node != msg.park_node || rel.park_id != msg.park_id)
    begin
      fail($sformatf("release of tracker %0d carries the wrong parked CompAck", rel.trk));
    end
    if (rel.keep != msg.rel_keep) begin
      fail($sformatf(
           "release of tracker %0d with keep %0b, pushed with %0b", rel.trk, rel.keep, msg.rel_keep
           ));
    end
    seen_keep[rel.keep] = 1'b1;
    rel_out[rel.trk]    = 1'b0;
    rel_left--;
  endtask

  // The model is updated in order within the edge
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Releases first, as one popped in the cycle its flit is taken is early
      if (rel_vld && rel_pop) begin
        check_rel();
      end
      if (tx_hdr_vld && tx_hdr_rdy) begin
        check_flit();
      end
      if (peer_lost && (tx_hdr_vld || tx_dat_vld)) begin
        fail("link valid after peer loss");
      end
      for (int vc = 0; vc < N_VC; vc++) begin
        if (ev_pop[vc]) begin
          check_event(vc);
        end
      end
      while (dchk_q.size() > 0 && dchk_q[0].due <= cycle) begin
        check_data(dchk_q.pop_front());
      end
      for (int port = 0; port < 2; port++) begin
        int vc;
        vc = (port == 0) ? int'(VC_RSP) : int'(VC_DAT);
        if (arr_vld[port]) begin
          if (arr_n[port] >= sent_n[vc]) begin
            fail($sformatf("arrival flag on port %0d with nothing sent", port));
          end else if (arr_trk[port] != rw_trk_t'(vc_ent[vc][arr_n[port]].msg.dst_trk)) begin
            fail($sformatf("arrival flag on port %0d names tracker %0d", port, arr_trk[port]));
          end
          arr_n[port]++;
        end
      end
      if (dbw_vld) begin
        rx_mem[dbw_slot][dbw_beat] <= dbw_data;
      end
      if (dbr_free_vld) begin
        if (!lslot_used[dbr_free_id] || !lslot_wait[dbr_free_id]) begin
          fail($sformatf("slot %0d freed that waits for no free", dbr_free_id));
        end
        lslot_used[dbr_free_id] = 1'b0;
        lslot_wait[dbr_free_id] = 1'b0;
      end
      if (dbr_vld && !lslot_used[dbr_slot]) begin
        fail($sformatf("read of slot %0d that holds no message", dbr_slot));
      end
      rd_pend = dbr_vld && dbr_gnt;
      rd_slot = dbr_slot;
      rd_beat = dbr_beat;

      // Corners reached
      for (int vc = 0; vc < N_VC; vc++) begin
        seen_afull[vc] = seen_afull[vc] || oq_afull[vc];
      end
      seen_no_crd[VC_REQ] = seen_no_crd[VC_REQ] || (u_vca.g_credit[0].crd_r == '0);
      seen_no_crd[VC_SNP] = seen_no_crd[VC_SNP] || (u_vca.g_credit[1].crd_r == '0);
      seen_no_crd[VC_RSP] = seen_no_crd[VC_RSP] || (u_vca.g_credit[2].crd_r == '0);
      seen_no_crd[VC_DAT] = seen_no_crd[VC_DAT] || (u_vca.g_credit[3].crd_r == '0);
      seen_rel_full[0]    = seen_rel_full[0] || !u_lnk.u_tx.rel_room[0];
      seen_rel_full[1]    = seen_rel_full[1] || !u_lnk.u_tx.rel_room[1];
      seen_snp_held       = seen_snp_held || u_lnk.u_tx.snp_vld_r;
    end else begin
      rd_pend = 1'b0;
    end
  end

  /* verilator lint_on BLKSEQ */

  always @(negedge clk) begin
    drive();
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic set_shape(int push, int pop, int rel_p, int link, int stall_p, int stall_l);
    // The release and link sides stall a quarter as often and as long as
    // the engine
    push_pct    = '{push, push, push, push};
    pop_pct     = pop;
    rel_pop_pct = rel_p;
    hdr_rdy_pct = link;
    dat_rdy_pct = link;
    gnt_pct     = 80;
    rel_pct     = 40;
    stall_pm    = '{stall_p, (stall_p + 3) / 4, (stall_p + 3) / 4};
    stall_len   = '{stall_l, (stall_l + 3) / 4, (stall_l + 3) / 4};
  endtask

  // The driver holds reset for RESET_CYCLES and pushes on every VC in the
  // first cycle after it
  task automatic apply_reset();
    reset_left = RESET_CYCLES;
    while (reset_left > 0 || !rst_n) begin
      @(posedge clk);
    end
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Stops pushing and lets everything drain, then checks that every message
  // arrived, every release was applied and every slot came back
  task automatic drain_and_check();
    int waited;
    pushing  = 1'b0;
    draining = 1'b1;
    waited   = 0;
    while (waited < DRAIN_CYCLES) begin
      logic done;
      @(posedge clk);
      waited++;
      done = (rel_left == 0) && (pk_vld == '0);
      for (int vc = 0; vc < N_VC; vc++) begin
        done = done && (lost_mode || (pop_n[vc] == vc_ent[vc].size()));
      end
      for (int slot = 0; slot < N_SLOT; slot++) begin
        done = done && !lslot_wait[slot];
      end
      done = done && (dchk_q.size() == 0);
      if (done) begin
        break;
      end
    end
    if (waited >= DRAIN_CYCLES) begin
      for (int vc = 0; vc < N_VC; vc++) begin
        fail(
            $sformatf(
            "VC %0d: %0d pushed, %0d sent, %0d popped", vc, vc_ent[vc].size(), sent_n[vc], pop_n[vc]
            ));
      end
      fail($sformatf("%0d releases not applied", rel_left));
    end
    draining = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle             = 0;
    errors            = 0;
    pushing           = 1'b0;
    draining          = 1'b0;
    lost_mode         = 1'b0;
    peer_lost         = 1'b0;
    rst_n             = 1'b0;
    reset_left        = 0;
    first_after_reset = 1'b0;
    oq_vld            = '0;
    oq_msg            = '0;
    stall_ev_r        = 0;
    stall_rel_r       = 0;
    stall_hdr_r       = 0;
    stall_dat_r       = 0;
    seen_afull        = '{default: 1'b0};
    seen_no_crd       = '{default: 1'b0};
    seen_rel_full     = '{default: 1'b0};
    seen_snp_held     = 1'b0;
    seen_three        = 1'b0;
    seen_keep         = '{default: 1'b0};
    set_shape(30, 60, 50, 80, 0, 1);
    apply_reset();
    pushing = 1'b1;

    case (test_name)
      // Light traffic, no stalls
      "basic": begin
        run(5000);
        drain_and_check();
      end

      // Engine, release pops and link held still for long windows, so the
      // receive queues use up their credits, the VC queues reach almost full
      // and the release queues fill
      "full": begin
        set_shape(70, 50, 30, 70, 5, 400);
        rel_pct = 80;
        run(30000);
        drain_and_check();
        for (int vc = 0; vc < N_VC; vc++) begin
          if (!seen_afull[vc]) fail($sformatf("VC %0d queue never almost full", vc));
        end
        for (int vc = 0; vc < int'(VC_DAT); vc++) begin
          if (!seen_no_crd[vc]) fail($sformatf("VC %0d never out of credits", vc));
        end
        if (!seen_rel_full[0] || !seen_rel_full[1]) fail("a release queue never filled");
        if (!seen_snp_held) fail("no snoop held behind data");
        if (!seen_three) fail("no flit with three headers");
      end

      // Resets at random points of busy traffic, with pushes in the first
      // cycle after each
      "reset": begin
        set_shape(60, 50, 40, 70, 10, 100);
        for (int round = 0; round < 4; round++) begin
          run(rand_int(500, 3000));
          apply_reset();
          for (int vc = 0; vc < N_VC; vc++) begin
            if (vc_ent[vc].size() == 0) fail($sformatf("no push on VC %0d after the reset", vc));
          end
        end
        run(2000);
        drain_and_check();
      end

      // Peer loss in busy traffic: the queues drain without the link and
      // every release and slot free still happens
      "lost": begin
        set_shape(60, 50, 40, 50, 10, 100);
        run(rand_int(2000, 4000));
        @(negedge clk);
        peer_lost = 1'b1;
        lost_mode = 1'b1;
        run(10);
        drain_and_check();
      end

      default: begin
        set_shape(rand_int(10, 80), rand_int(20, 90), rand_int(20, 90), rand_int(30, 100), rand_int(
                  0, 10), rand_int(1, 300));
        run(20000);
        drain_and_check();
      end
    endcase

    // Every run applies releases of both kinds
    if (!seen_keep[0] || !seen_keep[1]) fail("releases with keep clear and set not both seen");

    if (errors == 0) begin
      $display("PASS %s seed=%0d cycles=%0d", test_name, seed, cycle);
    end else begin
      $display("FAIL %s seed=%0d errors=%0d", test_name, seed, errors);
    end
    $finish;
  end

  initial begin
    #(10 * MAX_CYCLES);
    $display("FAIL %s seed=%0d time-out", test_name, seed);
    $finish;
  end

endmodule

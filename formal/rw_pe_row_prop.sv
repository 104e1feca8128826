// =============================================================================
// rw_pe_row_prop.sv
// Retired transitions checked against their table rows
// =============================================================================

// Most inputs drive only the proof harness, and the simulation checks read
// a few fields of whole records
/* verilator lint_off UNUSEDSIGNAL */
module rw_pe_row_prop
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_pe_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // ---------------------------------------------------------------------------
  // Inputs of the engine
  // ---------------------------------------------------------------------------
  input rw_node_t                 i_node_id,
  input logic                     i_en,
  input logic                     i_peer_lost,
  input logic                     i_lnk_up,
  input logic                     i_peer_absent,
  input logic                     i_fab_req_vld,
  input rw_evt_t                  i_fab_req_evt,
  input logic                     i_fab_snp_vld,
  input rw_evt_t                  i_fab_snp_evt,
  input logic                     i_fab_rsp_vld,
  input rw_evt_t                  i_fab_rsp_evt,
  input logic                     i_fab_dat_vld,
  input rw_evt_t                  i_fab_dat_evt,
  input logic                     i_lnk_req_vld,
  input rw_evt_t                  i_lnk_req_evt,
  input logic                     i_lnk_snp_vld,
  input rw_evt_t                  i_lnk_snp_evt,
  input logic                     i_lnk_rsp_vld,
  input rw_evt_t                  i_lnk_rsp_evt,
  input logic                     i_lnk_dat_vld,
  input rw_evt_t                  i_lnk_dat_evt,
  input logic                     i_wake_snp_vld,
  input logic                     i_wake_req_vld,
  input logic                     i_otrk_to_vld,
  input rw_trk_t                  i_otrk_to_trk,
  input rw_epoch_t                i_otrk_to_epoch,
  input logic                     i_itrk_to_vld,
  input rw_trk_t                  i_itrk_to_trk,
  input rw_epoch_t                i_itrk_to_epoch,
  input logic                     i_otrk_pl_vld,
  input rw_trk_t                  i_otrk_pl_trk,
  input logic                     i_itrk_pl_vld,
  input rw_trk_t                  i_itrk_pl_trk,
  input logic                     i_lrel_vld,
  input logic        [ N_TRK-1:0] i_trk_vld,
  input rw_state_t   [ N_TRK-1:0] i_trk_state,
  input logic        [ N_TRK-1:0] i_trk_rsp_arr,
  input rw_frel_e    [ N_TRK-1:0] i_trk_frel,
  input rw_trk_t     [       3:0] i_trk_free_id,
  input rw_trk_ent_t              i_trk_rd_ent,
  input rw_epoch_t                i_trk_rd_epoch,
  input logic                     i_cmp_hit,
  input rw_trk_t                  i_cmp_holder,
  input logic                     i_cmp_woke,
  input logic                     i_cmp_stale,
  input logic                     i_sf_rd_rdy,
  input logic                     i_sf_hit,
  input rw_way_t                  i_sf_hit_way,
  input rw_sfway_t                i_sf_hit_ent,
  input logic                     i_sf_alloc_ok,
  input rw_way_t                  i_sf_alloc_way,
  input logic                     i_sf_alloc_vic,
  input rw_sfway_t                i_sf_alloc_ent,
  input rw_slot_t    [       1:0] i_slot_free_id,
  input logic                     i_tbl_we,
  input logic        [TIDX_W-1:0] i_tbl_waddr,
  input logic        [ TBL_W-1:0] i_tbl_wdata,
  input logic                     i_tbl_re,

  // ---------------------------------------------------------------------------
  // Outputs of the engine
  // ---------------------------------------------------------------------------
  input logic                   o_fab_req_pop,
  input logic                   o_fab_snp_pop,
  input logic                   o_fab_rsp_pop,
  input logic                   o_fab_dat_pop,
  input logic                   o_lnk_req_pop,
  input logic                   o_lnk_snp_pop,
  input logic                   o_lnk_rsp_pop,
  input logic                   o_lnk_dat_pop,
  input logic                   o_otrk_to_pop,
  input logic                   o_itrk_to_pop,
  input logic                   o_otrk_pl_pop,
  input logic                   o_itrk_pl_pop,
  input logic                   o_trk_rd_vld,
  input rw_trk_t                o_trk_rd_trk,
  input logic                   o_trk_wr_vld,
  input rw_trk_t                o_trk_wr_trk,
  input rw_trk_ent_t            o_trk_wr_ent,
  input logic                   o_trk_st_vld,
  input rw_trk_t                o_trk_st_trk,
  input rw_state_t              o_trk_st_state,
  input rw_frel_e               o_trk_st_frel,
  input logic                   o_trk_free_vld,
  input rw_trk_t                o_trk_free_trk,
  input logic                   o_trk_ret_vld,
  input rw_trk_t                o_trk_ret_trk,
  input logic                   o_cfl_vld,
  input logic                   o_cfl_wkp,
  input logic                   o_cmp_vld,
  input rw_addr_t               o_cmp_addr,
  input logic                   o_sf_rd_vld,
  input rw_addr_t               o_sf_rd_addr,
  input logic                   o_sf_wr_vld,
  input rw_set_t                o_sf_wr_set,
  input rw_way_t                o_sf_wr_way,
  input rw_sfway_t              o_sf_wr_ent,
  input logic        [     1:0] o_slot_free_vld,
  input logic        [N_OQ-1:0] o_oq_vld,
  input rw_omsg_t    [N_OQ-1:0] o_oq_msg,
  input logic                   o_err_vld,
  input logic        [     3:0] o_err_code,
  input rw_tidx_t               o_err_tidx,
  input rw_trk_t                o_err_trk,
  input logic                   o_trc_vld,
  input rw_trc_t                o_trc
);

  // ---------------------------------------------------------------------------
  // Row decode
  // ---------------------------------------------------------------------------

  // The record leaves with the writes of its commit
  rw_tent_t            row;
  logic                rec;
  logic                rec_row;
  logic                rec_bad;
  logic                victim;
  rw_trk_t             target;
  logic                ack_parked;
  logic     [N_OQ-1:0] row_oq;

  assign row = o_trc.tent;
  assign rec = o_trc_vld && !o_trc.frel;
  assign rec_row = rec && row.vld && !o_trc.bad_row;
  assign rec_bad = rec && o_trc.bad_row;
  assign victim = (row.sf_op == SF_ALLOC) && o_sf_wr_vld && o_sf_wr_ent.pend;
  assign target = row.t_hold ? o_trc.holder : o_trc.trk;
  assign ack_parked = (row.frel == FREL_ON_TX) && (row.msg1.dst == OQ_FAB_RSP) &&
                      (row.msg1.var_ == 2'd2);

  always_comb begin
    row_oq = '0;
    if (row.msg0.dst != OQ_NONE) begin
      row_oq[row.msg0.dst-1] = 1'b1;
    end
    if ((row.msg1.dst != OQ_NONE) && !ack_parked) begin
      row_oq[row.msg1.dst-1] = 1'b1;
    end
    if (victim) begin
      row_oq[OQ_LNK_SNP-1] = 1'b1;
    end
  end

  // A link grant of the stored state goes out as the peer's poisoned ErrRsp
  // when that state is I, which the record does not show. The home's
  // CompAck is then left out and the row's other messages are sent.
  function automatic logic grant_msg(rw_tmsg_t tm);
    grant_msg = (tm.dst == OQ_LNK_DAT) && (tm.op == OP_COMP_DATA) && (tm.st == MST_TRK);
  endfunction

  function automatic logic ack_msg(rw_tmsg_t tm);
    ack_msg = (tm.dst == OQ_FAB_RSP) && (tm.var_ == 2'd2);
  endfunction

  logic            grant_trk;
  logic            no_grant;
  logic [N_OQ-1:0] ng_oq;

  assign grant_trk = grant_msg(row.msg0) || grant_msg(row.msg1);

  always_comb begin
    ng_oq               = row_oq;
    ng_oq[OQ_LNK_DAT-1] = 1'b0;
    ng_oq[OQ_LNK_RSP-1] = 1'b1;
    if (ack_msg(row.msg0) || ack_msg(row.msg1)) begin
      ng_oq[OQ_FAB_RSP-1] = 1'b0;
    end
  end

  assign no_grant = grant_trk && (o_oq_vld == ng_oq) &&
                    (o_oq_msg[OQ_LNK_RSP-1].op == OP_ERR_RSP) && o_oq_msg[OQ_LNK_RSP-1].poison &&
                    (o_oq_msg[OQ_LNK_RSP-1].cst == CST_I);

  function automatic logic fixed_state(rw_tmsg_t tm, rw_omsg_t msg);
    rw_cst_e cst;
    case (tm.st)
      MST_I, MST_PSN: cst = CST_I;
      MST_S:          cst = CST_S;
      MST_E:          cst = CST_E;
      MST_O:          cst = CST_O;
      default:        cst = CST_M;
    endcase
    if ((tm.dst == OQ_LNK_DAT) && (tm.var_ == 2'd2)) begin
      cst = cst_shared(cst);
    end
    fixed_state = (tm.st == MST_EVT) || (tm.st == MST_TRK) ||
                  ((msg.cst == cst) && ((tm.st != MST_PSN) || msg.poison));
  endfunction

  function automatic logic msg_ok(rw_tmsg_t tm, logic parked);
    msg_ok = (tm.dst == OQ_NONE) || parked ||
        ((o_oq_msg[tm.dst-1].op == tm.op) && fixed_state(tm, o_oq_msg[tm.dst-1]));
  endfunction

  // The tracker's arming after its row. FREL_ACK_TX arms nothing.
  rw_frel_e row_frel;

  assign row_frel = (row.frel == FREL_ACK_TX) ? FREL_NONE : row.frel;

  // ---------------------------------------------------------------------------
  // Table shadow
  // ---------------------------------------------------------------------------

  // The row in the record must be the one loaded at its index
`ifndef FORMAL
  logic [    TBL_W-1:0] shadow_r [TBL_DEPTH];
  logic [TBL_DEPTH-1:0] loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= '0;
    end else if (i_tbl_we) begin
      loaded_r[i_tbl_waddr] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_we) begin
      shadow_r[i_tbl_waddr] <= i_tbl_wdata;
    end
  end

  a_row_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_row && loaded_r[o_trc.tidx]) ||
      (row == shadow_r[o_trc.tidx]));

  a_bad_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_bad && loaded_r[o_trc.tidx]) ||
      (row == shadow_r[o_trc.tidx]));
`endif

  // ---------------------------------------------------------------------------
  // Checks of every retired transition
  // ---------------------------------------------------------------------------

  // Next state of the event's tracker, or of the holder under t_hold
  a_row_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_row && o_trk_st_vld && (o_trk_st_trk == target)) ||
      ((o_trk_st_state == (victim ? row.nxt_vic : row.nxt)) &&
       ((row.t_hold && (row.frel != FREL_ACK_TX)) || (o_trk_st_frel == row_frel))));

  a_row_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_row && row.t_hold && o_trc.holder_vld) ||
      (o_trk_st_vld && (o_trk_st_trk == o_trc.holder)));

  a_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_row && row.t_free) ||
      o_trc.trk_free || (o_trk_ret_vld && (o_trk_ret_trk == o_trc.trk)));

  // Exactly the row's queues, each with the row's opcode and any fixed state
  a_row_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_row) || (o_oq_vld == row_oq) || no_grant);

  a_row_msgs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rec_row) || (msg_ok(
      row.msg0, no_grant && (grant_msg(row.msg0) || ack_msg(row.msg0))
  ) && msg_ok(
      row.msg1, ack_parked || (no_grant && (grant_msg(row.msg1) || ack_msg(row.msg1)))
  )));

  // No filter write without an operation, and the state of a set
  a_row_sf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_row && (row.sf_op == SF_NONE)) || !o_sf_wr_vld);

  a_row_sf_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_row && (row.sf_op inside {SF_SET_I, SF_SET_S, SF_SET_O, SF_SET_E})) ||
      ((o_sf_wr_ent.st == rw_fst_e'(row.sf_op - SF_SET_I)) && (o_sf_wr_ent.pin == row.sf_pin) &&
       !o_sf_wr_ent.pend && (o_sf_wr_ent.tag == addr_tag(
      o_trc.addr
  )) && (o_sf_wr_set == addr_set(
      o_trc.addr
  ))));

  a_row_sf_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_row && (row.sf_op == SF_ALLOC)) ||
      o_sf_wr_ent.pin);

  a_row_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_row && (row.err != 4'd0)) ||
      (o_err_vld && (o_err_code == row.err) && (o_err_tidx == o_trc.tidx)));

  a_bad_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec_bad) ||
      (o_err_vld && (o_err_code == ERR_BAD_ROW) && (o_err_tidx == o_trc.tidx)));

  // The record agrees with the filter and tracker ports
  a_trc_sf :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec) ||
      ((o_trc.sf_wr == o_sf_wr_vld) &&
             (!o_sf_wr_vld || ((o_trc.sf_set == o_sf_wr_set) && (o_trc.sf_way == o_sf_wr_way) &&
                            (o_trc.sf_new == o_sf_wr_ent)))));

  a_trc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rec && o_trc.trk_free) ||
      ((o_trk_free_vld && (o_trk_free_trk == o_trc.trk)) ||
                                 (o_trk_ret_vld && (o_trk_ret_trk == o_trc.trk))));

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Proof harness: one event, one symbolic row
  // ---------------------------------------------------------------------------

  // Every task checks the first event the engine takes, with the row at its
  // key written through the table port before the enable. All tracker,
  // filter and CAM answers are symbolic constants, held in flops that are
  // never reset or loaded.
  rw_tidx_t                fv_idx;
  rw_tent_t                fv_row;
  rw_evt_t                 fv_evt;
  rw_trk_t                 fv_trk;
  rw_trk_ent_t             fv_ent;
  rw_trk_ent_t             fv_hent;
  rw_addr_t                fv_line;
  logic                    fv_cmp_hit;
  rw_trk_t                 fv_holder;
  logic                    fv_sf_hit;
  rw_way_t                 fv_sf_hit_way;
  rw_sfway_t               fv_sf_hit_ent;
  logic                    fv_alloc_ok;
  rw_way_t                 fv_alloc_way;
  logic                    fv_alloc_vic;
  rw_sfway_t               fv_alloc_ent;
  logic        [N_TRK-1:0] fv_trk_vld;
  rw_state_t   [N_TRK-1:0] fv_trk_state;
  logic        [N_TRK-1:0] fv_rsp_arr;
  rw_trk_t     [      3:0] fv_free_id;
  rw_slot_t    [      1:0] fv_slot_id;
  logic                    fv_peer_lost;
  rw_epoch_t               fv_to_epoch;
  rw_epoch_t               fv_stamp;

  always_ff @(posedge i_clk) begin
    fv_idx        <= fv_idx;
    fv_row        <= fv_row;
    fv_evt        <= fv_evt;
    fv_trk        <= fv_trk;
    fv_ent        <= fv_ent;
    fv_hent       <= fv_hent;
    fv_line       <= fv_line;
    fv_cmp_hit    <= fv_cmp_hit;
    fv_holder     <= fv_holder;
    fv_sf_hit     <= fv_sf_hit;
    fv_sf_hit_way <= fv_sf_hit_way;
    fv_sf_hit_ent <= fv_sf_hit_ent;
    fv_alloc_ok   <= fv_alloc_ok;
    fv_alloc_way  <= fv_alloc_way;
    fv_alloc_vic  <= fv_alloc_vic;
    fv_alloc_ent  <= fv_alloc_ent;
    fv_trk_vld    <= fv_trk_vld;
    fv_trk_state  <= fv_trk_state;
    fv_rsp_arr    <= fv_rsp_arr;
    fv_free_id    <= fv_free_id;
    fv_slot_id    <= fv_slot_id;
    fv_peer_lost  <= fv_peer_lost;
    fv_to_epoch   <= fv_to_epoch;
    fv_stamp      <= fv_stamp;
  end

  // Sequence: reset, one table write, then the engine enabled
  logic [1:0] step_r;
  logic       loaded;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (step_r != 2'd2) begin
      step_r <= step_r + 2'd1;
    end
  end

  assign loaded = (step_r == 2'd2);

  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Event taken
  // ---------------------------------------------------------------------------

  logic       [N_SRC-1:0] pops;
  logic                   pop;
  rw_pe_src_e             pop_src;
  logic                   taken_r;
  rw_pe_src_e             src_r;
  logic       [      3:0] age_r;
  logic                   done_r;

  always_comb begin
    pops              = '0;
    pops[SRC_FAB_REQ] = o_fab_req_pop;
    pops[SRC_FAB_SNP] = o_fab_snp_pop;
    pops[SRC_FAB_RSP] = o_fab_rsp_pop;
    pops[SRC_FAB_DAT] = o_fab_dat_pop;
    pops[SRC_LNK_REQ] = o_lnk_req_pop;
    pops[SRC_LNK_SNP] = o_lnk_snp_pop;
    pops[SRC_LNK_RSP] = o_lnk_rsp_pop;
    pops[SRC_LNK_DAT] = o_lnk_dat_pop;
    pops[SRC_OTRK_TO] = o_otrk_to_pop;
    pops[SRC_ITRK_TO] = o_itrk_to_pop;
    pops[SRC_OTRK_PL] = o_otrk_pl_pop;
    pops[SRC_ITRK_PL] = o_itrk_pl_pop;
    pop               = |pops;
    pop_src           = SRC_FAB_REQ;
    for (int s = N_SRC - 1; s >= 0; s--) begin
      if (pops[s]) begin
        pop_src = rw_pe_src_e'(s);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
      src_r   <= SRC_FAB_REQ;
      age_r   <= '0;
      done_r  <= 1'b0;
    end else begin
      if (pop && !taken_r) begin
        taken_r <= 1'b1;
        src_r   <= pop_src;
      end
      if (taken_r && !done_r && (age_r != 4'hF)) begin
        age_r <= age_r + 4'd1;
      end
      if (taken_r && rec) begin
        done_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  logic     cmp_vld_r;
  rw_addr_t cmp_addr_r;
  logic     sf_rd_vld_r;
  rw_addr_t sf_rd_addr_r;
  rw_trk_t  rd_trk_r;

  always_ff @(posedge i_clk) begin
    cmp_vld_r    <= o_cmp_vld;
    cmp_addr_r   <= o_cmp_addr;
    sf_rd_vld_r  <= o_sf_rd_vld;
    sf_rd_addr_r <= o_sf_rd_addr;
    rd_trk_r     <= o_trk_rd_trk;
  end

  // A CAM or filter answer is the line's only for a lookup of the line
  logic cmp_line;
  logic sf_line;

  assign cmp_line = (cmp_addr_r == fv_line);
  assign sf_line  = (sf_rd_addr_r == fv_line);

  always_comb begin
    if (i_rst_n) begin
      // Table loaded once, before the enable
      assume (i_tbl_we == (step_r == 2'd1));
      assume (i_tbl_waddr == fv_idx);
      assume (i_tbl_wdata == fv_row);
      assume (!i_tbl_re);
      assume (i_en == loaded);

      // No fast release armed or offered, no wake
      assume (i_trk_frel == '0);
      assume (!i_lrel_vld);
      assume (!i_wake_snp_vld && !i_wake_req_vld);

      // One event, the same on every source
      assume (!taken_r || !(i_fab_req_vld || i_fab_snp_vld || i_fab_rsp_vld || i_fab_dat_vld ||
                            i_lnk_req_vld || i_lnk_snp_vld || i_lnk_rsp_vld || i_lnk_dat_vld ||
                            i_otrk_to_vld || i_itrk_to_vld || i_otrk_pl_vld || i_itrk_pl_vld));
      assume (i_fab_req_evt == fv_evt && i_fab_snp_evt == fv_evt && i_fab_rsp_evt == fv_evt &&
              i_fab_dat_evt == fv_evt && i_lnk_req_evt == fv_evt && i_lnk_snp_evt == fv_evt &&
              i_lnk_rsp_evt == fv_evt && i_lnk_dat_evt == fv_evt);
      assume (i_otrk_to_trk == fv_trk && i_itrk_to_trk == fv_trk && i_otrk_pl_trk == fv_trk &&
              i_itrk_pl_trk == fv_trk);

      // A timeout's age epoch, and the stamp read with its entry. No state
      // write reaches the tracker before the event, so the stamp is a
      // constant, and a timeout is stale exactly when the two differ.
      assume (i_otrk_to_epoch == fv_to_epoch && i_itrk_to_epoch == fv_to_epoch);
      assume (i_trk_rd_epoch == fv_stamp);

      // Trackers, CAM, filter and slots
      assume (i_trk_vld == fv_trk_vld && i_trk_state == fv_trk_state && i_trk_rsp_arr == fv_rsp_arr);
      assume (i_trk_free_id == fv_free_id && i_slot_free_id == fv_slot_id);
      assume (i_trk_rd_ent == ((rd_trk_r == fv_holder) ? fv_hent : fv_ent));
      assume (i_cmp_hit == (fv_cmp_hit && cmp_line) && i_cmp_holder == fv_holder);
      assume (!i_cmp_woke && !i_cmp_stale);
      assume (i_sf_rd_rdy);
      assume (i_sf_hit == (fv_sf_hit && sf_line) && i_sf_hit_way == fv_sf_hit_way &&
              i_sf_hit_ent == fv_sf_hit_ent);
      assume (i_sf_alloc_ok == fv_alloc_ok && i_sf_alloc_way == fv_alloc_way &&
              i_sf_alloc_vic == fv_alloc_vic && i_sf_alloc_ent == fv_alloc_ent);
      assume (i_peer_lost == fv_peer_lost);

      // The link is up from the end of reset, so no new snoop is taken
      // while the peer is absent
      assume (i_lnk_up);
      assume (!i_peer_absent);
    end
  end

  // ---------------------------------------------------------------------------
  // Event and the engine's view of it
  // ---------------------------------------------------------------------------

  logic     is_new;
  rw_kind_e new_kind;
  rw_trk_t  ev_trk;
  rw_evt_t  ev;

  assign is_new = src_is_new(src_r);

  // Lookup reads the filter for new link requests and fabric snoops only
  logic sf_read;

  assign sf_read = (src_r == SRC_LNK_REQ) || (src_r == SRC_FAB_SNP);

  always_comb begin
    case (src_r)
      SRC_FAB_REQ: new_kind = KIND_OTRK;
      SRC_FAB_SNP: new_kind = KIND_SNP_OUT;
      SRC_LNK_REQ: new_kind = KIND_ITRK;
      default:     new_kind = KIND_SNP_IN;
    endcase
  end

  always_comb begin
    ev = fv_evt;
    if (src_r inside {SRC_OTRK_TO, SRC_ITRK_TO, SRC_OTRK_PL, SRC_ITRK_PL}) begin
      ev         = '0;
      ev.code    = fv_evt.code;
      ev.trk_vld = 1'b1;
      ev.trk     = fv_trk;
      if (src_is_timeout(src_r)) begin
        ev.id = rw_fid_t'(fv_to_epoch);
      end
    end
  end

  assign ev_trk = is_new ? fv_free_id[new_kind] : ev.trk;

  rw_tidx_t               exp_tidx;
  logic                   exp_drop;
  logic                   exp_bad;
  logic                   exp_new;
  logic                   exp_kept;
  logic                   exp_victim;
  logic                   exp_st_vld;
  rw_trk_t                exp_st_trk;
  rw_state_t              exp_st_state;
  rw_frel_e               exp_st_frel;
  logic                   exp_free_vld;
  logic                   exp_ret_vld;
  logic                   exp_wr_vld;
  rw_trk_t                exp_wr_trk;
  rw_trk_ent_t            exp_wr_ent;
  rw_trk_ent_t            exp_wr_mask;
  logic                   exp_wr2_vld;
  logic                   exp_hwr_vld;
  rw_trk_ent_t            exp_hwr_ent;
  rw_trk_ent_t            exp_hwr_mask;
  logic                   exp_vfree_vld;
  rw_slot_t               exp_vfree_slot;
  logic                   exp_sf_vld;
  rw_set_t                exp_sf_set;
  rw_way_t                exp_sf_way;
  logic                   exp_sf_way_known;
  rw_sfway_t              exp_sf_ent;
  rw_sfway_t              exp_sf_mask;
  logic        [N_OQ-1:0] exp_oq_vld;
  rw_omsg_t    [N_OQ-1:0] exp_oq_msg;
  rw_omsg_t    [N_OQ-1:0] exp_oq_mask;
  logic                   exp_oq_clash;
  logic                   exp_err_vld;
  logic        [     3:0] exp_err_code;

  rw_pe_spec u_spec (
    .i_src         (src_r),
    .i_evt         (ev),
    .i_trk         (ev_trk),
    .i_state       (fv_trk_state[ev_trk]),
    .i_ent         ((ev_trk == fv_holder) ? fv_hent : fv_ent),
    .i_holder_vld  (is_new && fv_cmp_hit),
    .i_holder      (fv_holder),
    .i_hstate      (fv_trk_state[fv_holder]),
    .i_hent        (fv_hent),
    .i_sf_hit      (sf_read && fv_sf_hit),
    .i_sf_hit_way  (fv_sf_hit_way),
    .i_sf_hit_ent  (fv_sf_hit_ent),
    .i_sf_alloc_way(fv_alloc_way),
    .i_sf_alloc_vic(fv_alloc_vic),
    .i_sf_alloc_ent(fv_alloc_ent),
    .i_slot0       (fv_slot_id[0]),
    .i_slot1       (fv_slot_id[1]),
    .i_rd_epoch    (fv_stamp),
    .i_row         (fv_row),
    .o_tidx        (exp_tidx),
    .o_drop        (exp_drop),
    .o_bad         (exp_bad),
    .o_new         (exp_new),
    .o_kept        (exp_kept),
    .o_victim      (exp_victim),
    .o_st_vld      (exp_st_vld),
    .o_st_trk      (exp_st_trk),
    .o_st_state    (exp_st_state),
    .o_st_frel     (exp_st_frel),
    .o_free_vld    (exp_free_vld),
    .o_ret_vld     (exp_ret_vld),
    .o_wr_vld      (exp_wr_vld),
    .o_wr_trk      (exp_wr_trk),
    .o_wr_ent      (exp_wr_ent),
    .o_wr_mask     (exp_wr_mask),
    .o_wr2_vld     (exp_wr2_vld),
    .o_hwr_vld     (exp_hwr_vld),
    .o_hwr_ent     (exp_hwr_ent),
    .o_hwr_mask    (exp_hwr_mask),
    .o_vfree_vld   (exp_vfree_vld),
    .o_vfree_slot  (exp_vfree_slot),
    .o_sf_vld      (exp_sf_vld),
    .o_sf_set      (exp_sf_set),
    .o_sf_way      (exp_sf_way),
    .o_sf_way_known(exp_sf_way_known),
    .o_sf_ent      (exp_sf_ent),
    .o_sf_mask     (exp_sf_mask),
    .o_oq_vld      (exp_oq_vld),
    .o_oq_msg      (exp_oq_msg),
    .o_oq_mask     (exp_oq_mask),
    .o_oq_clash    (exp_oq_clash),
    .o_err_vld     (exp_err_vld),
    .o_err_code    (exp_err_code)
  );

  // ---------------------------------------------------------------------------
  // Interface rules and the class of the task
  // ---------------------------------------------------------------------------

  function automatic logic code_of(rw_pe_src_e src, rw_ecode_e code);
    case (src)
      SRC_FAB_REQ:
      code_of = code inside {EV_H_F_RDS, EV_H_F_RDU, EV_H_F_CLU, EV_H_F_WB_M,
                                          EV_H_F_WB_O, EV_H_F_EVICT, EV_A_F_ERR};
      SRC_LNK_REQ:
      code_of = code inside {EV_A_L_RDS, EV_A_L_RDU, EV_A_L_CLU, EV_A_L_WB,
                                          EV_A_L_EVICT, EV_A_L_RDS_NH, EV_A_L_RDU_NH, EV_A_F_ERR};
      SRC_FAB_SNP: code_of = code inside {EV_A_F_SNPS, EV_A_F_SNPU, EV_A_F_ERR};
      SRC_LNK_SNP: code_of = code inside {EV_H_L_SNPS, EV_H_L_SNPU, EV_H_L_BINV, EV_H_L_ERR};
      SRC_FAB_RSP:
      code_of = code inside {EV_H_F_SNPRSP, EV_H_F_COMPACK, EV_A_F_COMP, EV_A_F_WRGO, EV_A_F_ERR};
      SRC_FAB_DAT: code_of = code inside {EV_H_F_SNPRSPDATA, EV_H_F_WRDATA, EV_A_F_COMPDATA};
      SRC_LNK_RSP:
      code_of = code inside {EV_H_L_COMP, EV_H_L_WRGO, EV_H_L_OWNED, EV_H_L_STALE,
                                          EV_H_L_ERR, EV_A_L_SNPRSP, EV_A_F_ERR};
      SRC_LNK_DAT:
      code_of = code inside {EV_H_L_COMPDATA, EV_A_L_WRDATA, EV_A_L_SNPRSPDATA, EV_H_L_ERR,
                                          EV_A_F_ERR};
      default: code_of = 1'b1;
    endcase
  endfunction

  logic task_src;
  logic fab_src;

  always_comb begin
    task_src = 1'b0;
`ifdef PE_ROW_REQ
    task_src = i_fab_req_vld || i_lnk_req_vld;
`elsif PE_ROW_SNP
    task_src = i_fab_snp_vld || (i_lnk_snp_vld && (fv_evt.code != EV_H_L_BINV));
`elsif PE_ROW_RSP
    task_src = i_fab_rsp_vld || i_fab_dat_vld || i_lnk_rsp_vld || i_lnk_dat_vld;
`elsif PE_ROW_EVICT
    task_src = i_lnk_req_vld || (i_lnk_snp_vld && (fv_evt.code == EV_H_L_BINV)) ||
               i_lnk_rsp_vld || i_lnk_dat_vld;
`elsif PE_ROW_TO
    task_src = i_otrk_to_vld || i_itrk_to_vld;
`elsif PE_ROW_PL
    task_src = i_otrk_pl_vld || i_itrk_pl_vld;
`endif
  end

  logic [N_SRC-1:0] src_vlds;

  assign src_vlds = {
    i_itrk_pl_vld,
    i_otrk_pl_vld,
    i_itrk_to_vld,
    i_otrk_to_vld,
    2'b00,
    i_lnk_dat_vld,
    i_lnk_rsp_vld,
    i_lnk_snp_vld,
    i_lnk_req_vld,
    i_fab_dat_vld,
    i_fab_rsp_vld,
    i_fab_snp_vld,
    i_fab_req_vld
  };

  logic side_ok;
  logic hw_free;
  logic err_new;
  logic lnk_misfit;

  // Undefined opcodes and misfit headers, as the link and fabric interfaces
  // code them. A new event of this kind meets none of the holder's cases.
  assign err_new = is_new && ((fv_evt.code == EV_H_L_ERR) || (fv_evt.code == EV_A_F_ERR));
  assign lnk_misfit = ((src_r == SRC_LNK_RSP) || (src_r == SRC_LNK_DAT)) &&
                      (fv_evt.code == EV_A_F_ERR);

  always_comb begin
    if (i_rst_n && !taken_r) begin
      // Only the sources of the task's class, one at a time
      assume ((src_vlds == '0) || task_src);
      assume ($countones(src_vlds) <= 1);
      for (int s = 0; s < N_SRC; s++) begin
        if (src_vlds[s]) begin
          assume (code_of(rw_pe_src_e'(s), fv_evt.code));
        end
      end
    end
  end

  // An event for a tracker names a valid one of its side. A new event's
  // tracker and slots are free ones of its kind.
  always_comb begin
    side_ok = kind_is_agent(trk_kind(ev.trk)) == (ev.code >= EV_A_L_RDS);
    if (src_r inside {SRC_OTRK_TO, SRC_OTRK_PL}) begin
      side_ok = !kind_is_agent(trk_kind(ev.trk));
    end else if (src_r inside {SRC_ITRK_TO, SRC_ITRK_PL}) begin
      side_ok = kind_is_agent(trk_kind(ev.trk));
    end
  end

  always_comb begin
    hw_free = 1'b1;
    if (is_new) begin
      hw_free = !fv_peer_lost &&
                !(fv_cmp_hit && (src_r inside {SRC_FAB_REQ, SRC_LNK_REQ}) &&
                  (fv_trk_state[fv_holder] == ST_IDLE) && !err_new) &&
                !(fv_cmp_hit && (src_r inside {SRC_FAB_SNP, SRC_LNK_SNP}) && fv_rsp_arr[fv_holder] &&
                  !err_new) &&
                !(fv_sf_hit && fv_sf_hit_ent.pend && !(err_new && (src_r == SRC_LNK_REQ))) &&
                !(fv_sf_hit && !fv_sf_hit_ent.pend && fv_sf_hit_ent.pin &&
                  (src_r == SRC_LNK_REQ) && !fv_cmp_hit && !err_new) &&
                !(!fv_sf_hit && code_allocates(fv_evt.code) && !fv_alloc_ok);
    end
  end

  always_comb begin
    if (i_rst_n && taken_r) begin
      assume (fv_evt.wake == 1'b0);
      assume ((int'(ev.trk) < N_TRK) && (int'(fv_holder) < N_TRK));
      assume (is_new ? !fv_evt.trk_vld : (ev.trk_vld && fv_trk_vld[ev.trk] && side_ok));
      assume (fv_evt.addr == fv_line || !is_new);
      assume (is_new || (((ev_trk == fv_holder) ? fv_hent.addr : fv_ent.addr) == fv_line));
      for (int k = 0; k < 4; k++) begin
        assume ((int'(fv_free_id[k]) < N_TRK) && (trk_kind(fv_free_id[k]) == rw_kind_e'(k)) &&
                !fv_trk_vld[fv_free_id[k]]);
      end
      assume (!fv_cmp_hit || (fv_trk_vld[fv_holder] && (fv_holder != ev_trk)));
      assume (fv_slot_id[0] != fv_slot_id[1] && fv_slot_id[0] != NO_SLOT && fv_slot_id[1] != NO_SLOT);
      assume (!fv_sf_hit || (fv_sf_hit_ent.tag == addr_tag(fv_line)));
      assume (fv_alloc_vic ? ((fv_alloc_ent.st != FST_I) && !fv_alloc_ent.pin && !fv_alloc_ent.pend &&
                              (fv_alloc_ent.tag != addr_tag(
          fv_line
      ))) : ((fv_alloc_ent.st == FST_I) && !fv_alloc_ent.pin && !fv_alloc_ent.pend));
      assume (hw_free);
      assume (exp_tidx == fv_idx);
    end
  end

  // ---------------------------------------------------------------------------
  // Rows the load rule admits
  // ---------------------------------------------------------------------------

  // The register block writes no row that the load rule refuses
  // (microarchitecture specification, section 4.5)
  always_comb begin
    if (i_rst_n) begin
      assume (!row_refused(fv_row));
    end
  end

`ifdef PE_ROW_EVICT
  // The eviction task takes the rows that allocate a way with a victim or
  // finish one, and the back-invalidations from the peer
  always_comb begin
    if (i_rst_n && taken_r) begin
      assume ((fv_evt.code == EV_H_L_BINV) ? (src_r == SRC_LNK_SNP)
              : (fv_row.vld && (((fv_row.sf_op == SF_ALLOC) && fv_alloc_vic && !fv_sf_hit) ||
                                (fv_row.sf_op == SF_VICDONE))));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Transition of the event against the specification
  // ---------------------------------------------------------------------------

  logic chk;
  logic oq_fields;

  assign chk = taken_r && !done_r && rec;

  always_comb begin
    oq_fields = 1'b1;
    for (int q = 0; q < N_OQ; q++) begin
      if (exp_oq_vld[q] && (((o_oq_msg[q] ^ exp_oq_msg[q]) & exp_oq_mask[q]) != '0)) begin
        oq_fields = 1'b0;
      end
    end
  end

  // Each task must reach a checked record of a valid row and of a bad one,
  // and the timeout task a stale timeout past its retirement
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_ev_row : cover (chk && !exp_bad);
      c_ev_bad : cover (chk && !fv_row.vld);
      c_ev_undef : cover (chk && fv_row.vld && exp_bad);
`ifdef PE_ROW_REQ
      c_ev_err_held : cover (chk && fv_row.vld && err_new && fv_cmp_hit);
`elsif PE_ROW_SNP
      c_ev_err_held : cover (chk && fv_row.vld && err_new && fv_cmp_hit);
      c_ev_hold_grant :
      cover (chk && !exp_bad && fv_row.t_hold && (fv_row.sf_op == SF_SET_TRK) &&
             (fv_row.frel == FREL_ACK_TX) && o_oq_vld[OQ_LNK_DAT-1] && o_oq_vld[OQ_FAB_DAT-1]);
`elsif PE_ROW_RSP
      c_ev_misfit : cover (chk && fv_row.vld && lnk_misfit);
`endif
`ifdef PE_ROW_TO
      c_ev_drop : cover (taken_r && exp_drop && (age_r == 4'd5));
`endif
    end
  end

  // A stale timeout leaves no record and writes nothing
  logic writes;

  assign writes = o_trk_wr_vld || o_trk_st_vld || o_trk_free_vld || o_trk_ret_vld || o_cfl_vld ||
                  o_sf_wr_vld || (o_slot_free_vld != '0) || (o_oq_vld != '0) || o_err_vld;

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      // Retired within the five stages, unless stale
      a_ev_retired : assert (!taken_r || done_r || (age_r < 4'd5) || rec || exp_drop);
      a_ev_dropped : assert (!(taken_r && exp_drop) || (!o_trc_vld && !writes));

      if (chk) begin
        a_ev_key : assert (o_trc.tidx == exp_tidx);
        a_ev_row : assert (o_trc.tent == fv_row);
        a_ev_bad : assert (o_trc.bad_row == exp_bad);
        a_ev_trk : assert (o_trc.trk == ev_trk);
        a_ev_addr : assert (o_trc.addr == fv_line);

        a_ev_oq_vld : assert (o_oq_vld == exp_oq_vld);
        a_ev_oq_fields : assert (oq_fields);
        // No two expected messages need one queue
        a_ev_oq_once : assert (!exp_oq_clash);
        a_ev_wr_hold : assert (!exp_wr2_vld || (o_trk_wr_vld && (o_trk_wr_trk == fv_holder)));
        a_ev_wr_holder :
        assert (!exp_hwr_vld || (o_trk_wr_vld && (o_trk_wr_trk == fv_holder) &&
                                 (((o_trk_wr_ent ^ exp_hwr_ent) & exp_hwr_mask) == '0)));
        a_ev_vslot_free :
        assert (exp_bad || ((o_trc.vslot_free == exp_vfree_vld) &&
                            (!exp_vfree_vld || (o_trc.vslot_freed == exp_vfree_slot))));
`ifdef PE_ROW_KNOWN
        a_ev_wr_known :
        assert (!(exp_wr2_vld && exp_kept) || (o_trk_wr_vld && (o_trk_wr_trk == exp_wr_trk) &&
                                               (((o_trk_wr_ent ^ exp_wr_ent) & exp_wr_mask) == '0)));
`endif

        a_ev_st :
        assert (!exp_st_vld || (o_trk_st_vld && (o_trk_st_trk == exp_st_trk) &&
                                          (o_trk_st_state == exp_st_state) &&
                                          ((fv_row.t_hold && (fv_row.frel != FREL_ACK_TX)) ||
                                           (o_trk_st_frel == exp_st_frel))));
        a_ev_st_none : assert (exp_st_vld || !o_trk_st_vld || fv_row.t_hold || exp_bad);
        a_ev_free :
        assert (exp_bad || (exp_free_vld == (o_trk_free_vld && (o_trk_free_trk == ev_trk))));
        a_ev_ret :
        assert (!(!exp_bad && exp_ret_vld) ||
                           ((o_trk_ret_vld && (o_trk_ret_trk == ev_trk)) || (o_trk_free_vld && (o_trk_free_trk == ev_trk))));
        a_ev_wr :
        assert (!exp_wr_vld || (o_trk_wr_vld && (o_trk_wr_trk == exp_wr_trk) &&
                                          (((o_trk_wr_ent ^ exp_wr_ent) & exp_wr_mask) == '0)));

        a_ev_wake :
        assert ((o_cfl_vld && o_cfl_wkp) ==
                            (!exp_bad && (fv_row.wake || (fv_row.sf_op == SF_VICDONE))));

        a_ev_sf_vld : assert (o_sf_wr_vld == exp_sf_vld);
        a_ev_sf_ent :
        assert (!exp_sf_vld || ((o_sf_wr_set == exp_sf_set) &&
                                              (!exp_sf_way_known || (o_sf_wr_way == exp_sf_way)) &&
                                              (((o_sf_wr_ent ^ exp_sf_ent) & exp_sf_mask) == '0)));

        a_ev_err :
        assert (!exp_err_vld || (o_err_vld && (o_err_code == exp_err_code) &&
                                            (o_err_tidx == exp_tidx) && (o_err_trk == ev_trk)));
      end
    end
  end
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

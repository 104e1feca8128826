// =============================================================================
// rw_lnk_tx.sv
// Link transmit, flit packing and data lane
// =============================================================================

module rw_lnk_tx
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_peer_lost,

  // Link transmit lanes
  output logic                   o_tx_hdr_vld,
  output rw_hflit_t              o_tx_hdr,
  input  logic                   i_tx_hdr_rdy,
  output logic                   o_tx_dat_vld,
  output logic      [FLIT_W-1:0] o_tx_dat,
  output rw_dtag_t               o_tx_dtag,
  input  logic                   i_tx_dat_rdy,

  // Headers offered by the VC arbiter
  input  logic     [3:0] i_pk_vld,
  input  rw_omsg_t [3:0] i_pk_msg,
  output logic           o_pk_rdy,

  // Receive queue entries freed by the engine, one bit per VC
  input logic [3:0] i_crd_free,

  // Fast release after transmission
  output logic    o_rel_vld,
  output rw_rel_t o_rel,
  input  logic    i_rel_pop,

  // Data buffer beat read
  output logic     o_dbr_vld,
  output rw_slot_t o_dbr_slot,
  output logic     o_dbr_beat,
  input  logic     i_dbr_gnt,
  input  rw_beat_t i_dbr_data,
  output logic     o_dbr_free_vld,
  output rw_slot_t o_dbr_free_id
);

  localparam int N_VC = 4;
  localparam int MSG_Q = 4;
  localparam int DCNT_W = $clog2(MSG_Q + 1);
  localparam int REL_RSP_Q = 2;
  localparam int REL_DAT_Q = 6;
  localparam int OWED_W = $clog2(LNK_Q_MAX + 1);
  localparam logic [LCRD_W-1:0] CRD_MAX = '1;

  // ===========================================================================
  // Header lane
  // ===========================================================================

  logic                   hdr_vld_r;
  rw_hflit_t              hdr_r;
  logic                   hdr_dat_r;
  logic                   hdr_free;
  logic                   hdr_sent;
  logic                   hdr_load;
  logic                   pk_take;
  logic                   pk_flit;
  logic                   rel_ok;
  logic      [       1:0] rel_room;
  logic      [       1:0] hdr_rel_r;

  rw_lhdr_t  [  N_VC-1:0] pk_hdr;
  rw_rel_t                rsp_rel;
  rw_rel_t                dat_rel;

  logic                   dat_room;
  logic      [DCNT_W-1:0] dat_count;
  logic                   dat_push;
  logic                   dh_vld;
  logic                   dh_soon;
  rw_lhdr_t               dh;
  logic                   dh_rel_vld;
  logic                   dh_take;

  logic                   snp_vld_r;
  rw_lhdr_t               snp_r;
  logic      [DCNT_W-1:0] snp_wait_r;
  logic      [DCNT_W-1:0] snp_wait;
  logic                   snp_soon;
  logic                   snp_go;
  logic                   snp_hold;
  logic                   snp_direct;

  logic      [       1:0] other_count;
  logic                   other_fit;

  // After peer loss the lanes run on as if the link took every flit, with
  // valid held low at the ports. Discarded messages so free their slots and
  // apply their releases by the usual paths.
  assign hdr_free = !hdr_vld_r || i_tx_hdr_rdy || i_peer_lost;
  assign hdr_sent = hdr_vld_r && (i_tx_hdr_rdy || i_peer_lost);
  assign rel_ok   = (!i_pk_vld[VC_RSP] || !i_pk_msg[VC_RSP].rel_vld || rel_room[0]) &&
                    (!i_pk_vld[VC_DAT] || !i_pk_msg[VC_DAT].rel_vld || rel_room[1]);
  assign dat_push = pk_take && i_pk_vld[VC_DAT];

  always_comb begin
    other_count = '0;
    for (int vc = 0; vc < VC_DAT; vc++) begin
      other_count = other_count + 2'(i_pk_vld[vc]);
    end
  end

  // A data header whose data has gone and a released snoop take their slots
  // ahead of the arbiter. The arbiter waits when its headers might not fit,
  // judged from flops. Data messages enter the data queue while the header
  // register is held.
  assign other_fit = (32'(other_count) + 32'(dh_soon) + 32'(snp_soon)) <= LHDR_SLOTS;

  assign o_pk_rdy = (hdr_free || (i_pk_vld[VC_DAT-1:0] == '0)) && other_fit &&
                    (!i_pk_vld[VC_SNP] || !snp_vld_r) && (!i_pk_vld[VC_DAT] || dat_room) && rel_ok;
  assign pk_take = o_pk_rdy && (i_pk_vld != '0);

  // ---------------------------------------------------------------------------
  // Snoop behind earlier data
  // ---------------------------------------------------------------------------

  // A snoop waits in a holding register until every data header taken before
  // it has been placed in an earlier flit, so a BackInv never passes the data
  // of its line. The register empties without the arbiter, so a snoop offered
  // while it is full only delays the arbiter.
  assign snp_wait = dat_count + DCNT_W'(dat_push) - DCNT_W'(dh_take);
  assign snp_hold = pk_take && i_pk_vld[VC_SNP] && ((dat_count != '0) || dat_push);
  assign snp_direct = pk_take && i_pk_vld[VC_SNP] && !snp_hold;
  assign snp_soon = snp_vld_r && (snp_wait_r == '0);
  assign snp_go = snp_soon && hdr_free;
  assign pk_flit = pk_take && (i_pk_vld[VC_REQ] || i_pk_vld[VC_RSP] || snp_direct);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_vld_r  <= 1'b0;
      snp_wait_r <= '0;
    end else if (snp_hold) begin
      snp_vld_r  <= 1'b1;
      snp_wait_r <= snp_wait;
    end else begin
      snp_vld_r  <= snp_vld_r && !snp_go;
      snp_wait_r <= snp_wait_r - DCNT_W'(dh_take && (snp_wait_r != '0));
    end
  end

  always_ff @(posedge i_clk) begin
    if (snp_hold) begin
      snp_r <= pk_hdr[VC_SNP];
    end
  end

  // ---------------------------------------------------------------------------
  // In-band credit return
  // ---------------------------------------------------------------------------

  logic [N_VC-1:0][OWED_W-1:0] crd_owed_r;
  logic [N_VC-1:0][LCRD_W-1:0] crd_send;
  logic                        crd_owed_any;

  always_comb begin
    crd_owed_any = 1'b0;
    for (int vc = 0; vc < N_VC; vc++) begin
      crd_send[vc] = (crd_owed_r[vc] > OWED_W'(CRD_MAX)) ? CRD_MAX : crd_owed_r[vc][LCRD_W-1:0];
      crd_owed_any = crd_owed_any || (crd_owed_r[vc] != '0);
    end
  end

  // A flit goes out when headers are taken or credits are owed
  assign dh_take  = dh_vld && hdr_free;
  assign hdr_load = hdr_free && (pk_flit || dh_take || snp_go || crd_owed_any);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crd_owed_r <= '0;
    end else begin
      for (int vc = 0; vc < N_VC; vc++) begin
        crd_owed_r[vc] <= crd_owed_r[vc] + OWED_W'(i_crd_free[vc]) - (hdr_load ? OWED_W'(crd_send[vc]) : '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Flit packing
  // ---------------------------------------------------------------------------

  logic      [N_VC-1:0] pk_in_flit;
  rw_hflit_t            flit;

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_pk_hdr
    always_comb begin
      pk_hdr[vc]         = '0;
      pk_hdr[vc].vld     = 1'b1;
      pk_hdr[vc].vc      = rw_vc_e'(vc);
      pk_hdr[vc].op      = i_pk_msg[vc].op;
      pk_hdr[vc].addr    = i_pk_msg[vc].addr;
      pk_hdr[vc].src_trk = i_pk_msg[vc].src_trk;
      pk_hdr[vc].dst_trk = i_pk_msg[vc].dst_trk;
      pk_hdr[vc].slot    = i_pk_msg[vc].rslot;
      pk_hdr[vc].cst     = i_pk_msg[vc].cst;
      pk_hdr[vc].dirty   = i_pk_msg[vc].dirty;
      pk_hdr[vc].poison  = i_pk_msg[vc].poison;
      pk_hdr[vc].nh      = i_pk_msg[vc].nh;
    end
  end

  // Release records, carried by responses and data messages only
  assign rsp_rel = '{
          trk: i_pk_msg[VC_RSP].rel_trk,
          keep: i_pk_msg[VC_RSP].rel_keep,
          park_vld: i_pk_msg[VC_RSP].park_vld,
          park_node: i_pk_msg[VC_RSP].park_node,
          park_id: i_pk_msg[VC_RSP].park_id
      };
  assign dat_rel = '{
          trk: i_pk_msg[VC_DAT].rel_trk,
          keep: i_pk_msg[VC_DAT].rel_keep,
          park_vld: i_pk_msg[VC_DAT].park_vld,
          park_node: i_pk_msg[VC_DAT].park_node,
          park_id: i_pk_msg[VC_DAT].park_id
      };

  // Arbiter headers placed in this flit
  always_comb begin
    pk_in_flit         = '0;
    pk_in_flit[VC_REQ] = pk_take && i_pk_vld[VC_REQ];
    pk_in_flit[VC_SNP] = snp_direct;
    pk_in_flit[VC_RSP] = pk_take && i_pk_vld[VC_RSP];
  end

  // Every VC has its own slot and a request takes the first one left free.
  // The slot multiplexers are then two or three inputs wide.
  logic req_in;
  logic snp_in;

  assign req_in = pk_in_flit[VC_REQ];
  assign snp_in = snp_go || snp_direct;

  always_comb begin
    flit = '0;
    for (int vc = 0; vc < N_VC; vc++) begin
      flit.crd[vc*LCRD_W+:LCRD_W] = crd_send[vc];
    end

    if (dh_take) begin
      flit.hdr[0] = dh;
    end else if (req_in) begin
      flit.hdr[0] = pk_hdr[VC_REQ];
    end

    if (snp_go) begin
      flit.hdr[1] = snp_r;
    end else if (snp_direct) begin
      flit.hdr[1] = pk_hdr[VC_SNP];
    end else if (req_in && dh_take) begin
      flit.hdr[1] = pk_hdr[VC_REQ];
    end

    if (pk_in_flit[VC_RSP]) begin
      flit.hdr[2] = pk_hdr[VC_RSP];
    end else if (req_in && dh_take && snp_in) begin
      flit.hdr[2] = pk_hdr[VC_REQ];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_vld_r <= 1'b0;
      hdr_dat_r <= 1'b0;
    end else if (hdr_load) begin
      hdr_vld_r <= 1'b1;
      hdr_dat_r <= dh_take;
    end else if (hdr_sent) begin
      hdr_vld_r <= 1'b0;
      hdr_dat_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_load) begin
      hdr_r <= flit;
    end
  end

  // Valid is masked in the first reset cycle, before the flops clear
  assign o_tx_hdr_vld = hdr_vld_r && !i_peer_lost && i_rst_n;
  assign o_tx_hdr     = hdr_r;

  // ===========================================================================
  // Data lane
  // ===========================================================================

  rw_lnk_tx_data #(
    .MSG_Q(MSG_Q)
  ) u_data (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_peer_lost   (i_peer_lost),
    .i_push        (dat_push),
    .i_hdr         (pk_hdr[VC_DAT]),
    .i_lslot       (i_pk_msg[VC_DAT].lslot),
    .i_free        (i_pk_msg[VC_DAT].free_after),
    .i_rel_vld     (i_pk_msg[VC_DAT].rel_vld),
    .i_hdr_held    (hdr_vld_r && hdr_dat_r && !hdr_sent),
    .o_room        (dat_room),
    .o_count       (dat_count),
    .o_tx_dat_vld  (o_tx_dat_vld),
    .o_tx_dat      (o_tx_dat),
    .o_tx_dtag     (o_tx_dtag),
    .i_tx_dat_rdy  (i_tx_dat_rdy),
    .o_hdr_vld     (dh_vld),
    .o_hdr_soon    (dh_soon),
    .o_hdr         (dh),
    .o_hdr_rel_vld (dh_rel_vld),
    .i_hdr_take    (dh_take),
    .o_dbr_vld     (o_dbr_vld),
    .o_dbr_slot    (o_dbr_slot),
    .o_dbr_beat    (o_dbr_beat),
    .i_dbr_gnt     (i_dbr_gnt),
    .i_dbr_data    (i_dbr_data),
    .o_dbr_free_vld(o_dbr_free_vld),
    .o_dbr_free_id (o_dbr_free_id)
  );

  // ===========================================================================
  // Release queues
  // ===========================================================================

  // A release is queued when its message is taken and is held back until the
  // flit that carries its header has been taken
  logic    [1:0] rel_wr;
  rw_rel_t [1:0] rel_wr_data;
  logic    [1:0] rel_sent;

  assign rel_wr[0]      = pk_take && i_pk_vld[VC_RSP] && i_pk_msg[VC_RSP].rel_vld;
  assign rel_wr[1]      = pk_take && i_pk_vld[VC_DAT] && i_pk_msg[VC_DAT].rel_vld;
  assign rel_wr_data[0] = rsp_rel;
  assign rel_wr_data[1] = dat_rel;
  assign rel_sent       = hdr_sent ? hdr_rel_r : 2'b00;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_rel_r <= '0;
    end else if (hdr_load) begin
      hdr_rel_r[0] <= pk_in_flit[VC_RSP] && i_pk_msg[VC_RSP].rel_vld;
      hdr_rel_r[1] <= dh_take && dh_rel_vld;
    end else if (hdr_sent) begin
      hdr_rel_r <= '0;
    end
  end

  rw_lnk_tx_rel #(
    .RSP_Q(REL_RSP_Q),
    .DAT_Q(REL_DAT_Q)
  ) u_rel (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_wr     (rel_wr),
    .i_wr_rel (rel_wr_data),
    .o_room   (rel_room),
    .i_sent   (rel_sent),
    .o_rel_vld(o_rel_vld),
    .o_rel    (o_rel),
    .i_rel_pop(i_rel_pop)
  );

  // The arbiter message format is shared with the engine, and a link header
  // carries only part of it.
  logic unused_fields;
  assign unused_fields = ^i_pk_msg;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if ((LNK_REQ_Q > LNK_Q_MAX) || (LNK_SNP_Q > LNK_Q_MAX)) begin : g_bad_cap
    $error("rw_lnk_tx: LNK_Q_MAX must be the largest link receive queue");
  end

  if (LHDR_SLOTS != 3) begin : g_bad_slots
    $error("rw_lnk_tx: the slot placement is written for three header slots");
  end

`ifndef SYNTHESIS
  rw_hflit_t tx_hdr_q;

  always_ff @(posedge i_clk) begin
    tx_hdr_q <= o_tx_hdr;
  end

  logic [2:0] pk_offered;
  logic       hdr_wait;

  assign hdr_wait = o_tx_hdr_vld && !i_tx_hdr_rdy;

  always_comb begin
    pk_offered = '0;
    for (int vc = 0; vc < N_VC; vc++) begin
      pk_offered = pk_offered + 3'(i_pk_vld[vc]);
    end
  end

  a_three_per_flit :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !i_peer_lost |-> (int'(pk_offered) <= LHDR_SLOTS)
  );

  a_hdr_stable :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    hdr_wait |=> (o_tx_hdr == tx_hdr_q) || i_peer_lost
  );

  // No taken header is left out of the flit
  int flit_need;

  always_comb begin
    flit_need = int'(dh_take) + int'(snp_go);
    for (int vc = 0; vc < VC_DAT; vc++) begin
      flit_need = flit_need + int'(pk_in_flit[vc]);
    end
  end

  a_flit_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flit_need <= LHDR_SLOTS);

  // A held snoop and a snoop from the arbiter never share a flit
  a_one_snoop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(snp_go && snp_direct));

  // A snoop passes no data header taken before it
  a_snoop_behind_data :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    snp_direct |-> (dat_count == '0) && !dat_push
  );


  a_data_vc_has_data :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_pk_vld[VC_DAT] |-> i_pk_msg[VC_DAT].dat_vld
  );

  a_other_vc_no_data :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !(i_pk_vld[VC_REQ] && i_pk_msg[VC_REQ].dat_vld) &&
    !(i_pk_vld[VC_SNP] && i_pk_msg[VC_SNP].dat_vld) &&
    !(i_pk_vld[VC_RSP] && i_pk_msg[VC_RSP].dat_vld)
  );

  // Requests and snoops never carry a release
  a_rel_on_answers :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !(i_pk_vld[VC_REQ] && i_pk_msg[VC_REQ].rel_vld) &&
    !(i_pk_vld[VC_SNP] && i_pk_msg[VC_SNP].rel_vld)
  );

  localparam int RX_CAP[N_VC] = '{LNK_REQ_Q, LNK_SNP_Q, LNK_RSP_Q, LNK_DAT_Q};

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_owed_chk
    a_owed_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(crd_owed_r[vc]) <= RX_CAP[vc]);
  end
`endif

endmodule

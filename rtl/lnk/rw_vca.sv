// =============================================================================
// rw_vca.sv
// Link VC queues, credits and arbitration
// =============================================================================

module rw_vca
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_peer_lost,

  // Engine output queues: request, snoop, response, data
  input  logic     [3:0] i_oq_vld,
  input  rw_omsg_t [3:0] i_oq_msg,
  output logic     [3:0] o_oq_afull,

  // Credits returned by the peer
  input logic     i_crd_vld,
  input rw_lcrd_t i_crd,

  // Headers for the next flit
  output logic     [3:0] o_pk_vld,
  output rw_omsg_t [3:0] o_pk_msg,
  input  logic           i_pk_rdy
);

  localparam int N_VC = 4;
  localparam int STARVE_LIMIT = 8;
  localparam int STARVE_W = $clog2(STARVE_LIMIT + 1);
  localparam int CNT_W = $clog2(OUT_Q + 1);

  // Peer receive capacities, in VC order
  localparam int VC_CAP[N_VC] = '{LNK_REQ_Q, LNK_SNP_Q, LNK_RSP_Q, LNK_DAT_Q};

  // Data headers are numbered as they are pushed, modulo 2 ** SEQ_W
  localparam int SEQ_W = 5;

  // Queue entry, the part of an engine message that reaches the link
  typedef struct packed {
    rw_op_e             op;
    rw_addr_t           addr;
    rw_cst_e            cst;
    logic               dirty;
    logic               poison;
    logic               nh;
    logic [LTRK_W-1:0]  src_trk;
    logic [LTRK_W-1:0]  dst_trk;
    logic [LSLOT_W-1:0] rslot;
    rw_slot_t           lslot;
    logic               dat_vld;
    logic               free_after;
    logic               rel_vld;
    logic               rel_keep;
    rw_trk_t            rel_trk;
    logic               park_vld;
    rw_node_t           park_node;
    rw_fid_t            park_id;
    logic [SEQ_W-1:0]   dat_mark;
  } vq_ent_t;

  localparam int ENT_W = $bits(vq_ent_t);

  // ---------------------------------------------------------------------------
  // VC queues
  // ---------------------------------------------------------------------------

  logic    [ N_VC-1:0]            q_vld;
  vq_ent_t [ N_VC-1:0]            q_in;
  vq_ent_t [ N_VC-1:0]            q_head;
  logic    [SEQ_W-1:0]            dat_mark;
  logic    [ N_VC-1:0][CNT_W-1:0] q_count;
  logic    [ N_VC-1:0]            q_pop;

  // Fields that the message builder never sets on a VC are not stored there,
  // so synthesis drops their flops. The assertions below hold the builder to it.
  localparam logic [N_VC-1:0] HAS_NH = 4'b0001;
  localparam logic [N_VC-1:0] HAS_DST = 4'b1100;
  localparam logic [N_VC-1:0] HAS_SLOT = 4'b1000;
  localparam logic [N_VC-1:0] HAS_REL = 4'b1100;

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_queue
    always_comb begin
      q_in[vc]         = '0;
      q_in[vc].op      = i_oq_msg[vc].op;
      q_in[vc].addr    = i_oq_msg[vc].addr;
      q_in[vc].cst     = i_oq_msg[vc].cst;
      q_in[vc].dirty   = i_oq_msg[vc].dirty;
      q_in[vc].poison  = i_oq_msg[vc].poison;
      q_in[vc].src_trk = i_oq_msg[vc].src_trk;
      q_in[vc].rslot   = i_oq_msg[vc].rslot;
      if (HAS_NH[vc]) begin
        q_in[vc].nh = i_oq_msg[vc].nh;
      end
      if (HAS_DST[vc]) begin
        q_in[vc].dst_trk = i_oq_msg[vc].dst_trk;
      end
      if (HAS_SLOT[vc]) begin
        q_in[vc].lslot      = i_oq_msg[vc].lslot;
        q_in[vc].dat_vld    = 1'b1;
        q_in[vc].free_after = i_oq_msg[vc].free_after;
      end
      if (HAS_REL[vc]) begin
        q_in[vc].rel_vld   = i_oq_msg[vc].rel_vld;
        q_in[vc].rel_keep  = i_oq_msg[vc].rel_keep;
        q_in[vc].rel_trk   = i_oq_msg[vc].rel_trk;
        q_in[vc].park_vld  = i_oq_msg[vc].park_vld;
        q_in[vc].park_node = i_oq_msg[vc].park_node;
        q_in[vc].park_id   = i_oq_msg[vc].park_id;
      end
      if (vc == VC_SNP) begin
        q_in[vc].dat_mark = dat_mark;
      end
    end

    rw_head_fifo #(
      .DEPTH(OUT_Q),
      .WIDTH(ENT_W)
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_oq_vld[vc]),
      .i_data (q_in[vc]),
      .i_pop  (q_pop[vc]),
      .o_vld  (q_vld[vc]),
      .o_data (q_head[vc]),
      .o_count(q_count[vc])
    );

    // Registered from the next count, so select reads a flop
    logic [CNT_W-1:0] count_nxt;
    logic             afull_r;

    assign count_nxt = q_count[vc] + CNT_W'(i_oq_vld[vc]) - CNT_W'(q_pop[vc]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        afull_r <= 1'b0;
      end else begin
        afull_r <= (OUT_Q - int'(count_nxt)) < OUT_Q_AFULL;
      end
    end

    assign o_oq_afull[vc] = afull_r;

    always_comb begin
      o_pk_msg[vc]            = '0;
      o_pk_msg[vc].dst        = rw_oq_e'(int'(OQ_LNK_REQ) + vc);
      o_pk_msg[vc].op         = q_head[vc].op;
      o_pk_msg[vc].addr       = q_head[vc].addr;
      o_pk_msg[vc].cst        = q_head[vc].cst;
      o_pk_msg[vc].dirty      = q_head[vc].dirty;
      o_pk_msg[vc].poison     = q_head[vc].poison;
      o_pk_msg[vc].nh         = q_head[vc].nh;
      o_pk_msg[vc].src_trk    = q_head[vc].src_trk;
      o_pk_msg[vc].dst_trk    = q_head[vc].dst_trk;
      o_pk_msg[vc].rslot      = q_head[vc].rslot;
      o_pk_msg[vc].lslot      = q_head[vc].lslot;
      o_pk_msg[vc].dat_vld    = q_head[vc].dat_vld;
      o_pk_msg[vc].free_after = q_head[vc].free_after;
      o_pk_msg[vc].rel_vld    = q_head[vc].rel_vld;
      o_pk_msg[vc].rel_keep   = q_head[vc].rel_keep;
      o_pk_msg[vc].rel_trk    = q_head[vc].rel_trk;
      o_pk_msg[vc].park_vld   = q_head[vc].park_vld;
      o_pk_msg[vc].park_node  = q_head[vc].park_node;
      o_pk_msg[vc].park_id    = q_head[vc].park_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Snoop behind data
  // ---------------------------------------------------------------------------

  // A snoop (a BackInv above all) must not overtake a data message pushed
  // before it, or the peer would see the BackInv before the CompData of its
  // line. A snoop records the number that the data VC pops must reach and
  // waits at the head until they do. A mark that has aliased into the window
  // of queued data only delays the snoop.
  logic [SEQ_W-1:0] dat_push_seq_r;
  logic [SEQ_W-1:0] dat_pop_seq_r;
  logic [SEQ_W-1:0] dat_live;
  logic [SEQ_W-1:0] snp_ahead;
  logic             snp_clear;

  assign dat_mark  = dat_push_seq_r + SEQ_W'(i_oq_vld[VC_DAT]);
  assign dat_live  = dat_push_seq_r - dat_pop_seq_r;
  assign snp_ahead = q_head[VC_SNP].dat_mark - dat_pop_seq_r;
  assign snp_clear = (snp_ahead == '0) || (snp_ahead > dat_live);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dat_push_seq_r <= '0;
      dat_pop_seq_r  <= '0;
    end else begin
      dat_push_seq_r <= dat_push_seq_r + SEQ_W'(i_oq_vld[VC_DAT]);
      dat_pop_seq_r  <= dat_pop_seq_r + SEQ_W'(q_pop[VC_DAT]);
    end
  end

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  logic [N_VC-1:0] crd_ok;

  for (genvar vc = 0; vc < N_VC; vc++) begin : g_credit
    localparam int VC_CRD_W = $clog2(VC_CAP[vc] + 1);

    logic [VC_CRD_W-1:0] crd_r;
    logic [VC_CRD_W-1:0] crd_ret;

    assign crd_ret    = i_crd_vld ? VC_CRD_W'(i_crd[vc*LCRD_W+:LCRD_W]) : '0;
    assign crd_ok[vc] = (crd_r != '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        crd_r <= VC_CRD_W'(VC_CAP[vc]);
      end else if (!i_peer_lost) begin
        crd_r <= crd_r + crd_ret - VC_CRD_W'(q_pop[vc]);
      end
    end

`ifndef SYNTHESIS
    a_crd_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(crd_r) <= VC_CAP[vc]);
`endif
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  // A flit has three header slots and four VCs, so a VC is left out only when
  // all four can send. The request VC is left out unless it has lost
  // STARVE_LIMIT flits in a row, in which case the snoop VC waits one flit.
  logic [    N_VC-1:0] ready;
  logic [    N_VC-1:0] offer;
  logic                starved;
  logic [STARVE_W-1:0] starve_r;
  logic                taken;

  always_comb begin
    ready         = q_vld & crd_ok;
    ready[VC_SNP] = ready[VC_SNP] && snp_clear;
  end
  assign starved = (int'(starve_r) >= STARVE_LIMIT);

  always_comb begin
    offer = ready;
    if (ready == '1) begin
      if (starved) begin
        offer[VC_SNP] = 1'b0;
      end else begin
        offer[VC_REQ] = 1'b0;
      end
    end
  end

  // Queues drain without credits once the peer is lost. Every offered VC is
  // valid, so an OR replaces the select and keeps the peer-lost input one
  // gate from the port.
  assign o_pk_vld = offer | (q_vld & {N_VC{i_peer_lost}});
  assign taken    = i_pk_rdy && (o_pk_vld != '0);
  assign q_pop    = taken ? o_pk_vld : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_r <= '0;
    end else if (taken) begin
      if (offer[VC_REQ] || !ready[VC_REQ]) begin
        starve_r <= '0;
      end else if (!starved) begin
        starve_r <= starve_r + 1'b1;
      end
    end
  end

  // The engine message format is shared with the fabric queues
  logic unused_fields;
  assign unused_fields = ^i_oq_msg;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar vc = 0; vc < N_VC; vc++) begin : g_chk
    a_no_push_full :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      i_oq_vld[vc] |-> (int'(q_count[vc]) < OUT_Q)
    );

    a_crd_not_negative :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      q_pop[vc] && !i_peer_lost |-> crd_ok[vc]
    );

    a_fields_stored :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      i_oq_vld[vc] |-> (HAS_NH[vc] || !i_oq_msg[vc].nh)
                    && (HAS_DST[vc] || (i_oq_msg[vc].dst_trk == '0))
                    && (HAS_SLOT[vc] || !i_oq_msg[vc].dat_vld && !i_oq_msg[vc].free_after)
                    && (HAS_REL[vc] || !i_oq_msg[vc].rel_vld && !i_oq_msg[vc].park_vld)
    );
  end

  a_snoop_after_data :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    q_pop[VC_SNP] && !i_peer_lost |-> snp_clear
  );

  a_dat_live_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(dat_live) <= OUT_Q);

  a_offer_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (offer & ~q_vld) == '0);

  a_three_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_peer_lost |-> (offer != '1));

  a_starve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(starve_r) <= STARVE_LIMIT);
`endif

endmodule

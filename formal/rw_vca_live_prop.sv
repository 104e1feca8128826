// =============================================================================
// rw_vca_live_prop.sv
// Bounded response of every VC under a fair link
// =============================================================================

module rw_vca_live_prop
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter  int CNT_W     = 3,
  parameter  int STARVE_W  = 4,
  parameter  int SEQ_W     = 5,
  localparam int REQ_CRD_W = $clog2(LNK_REQ_Q + 1),
  localparam int SNP_CRD_W = $clog2(LNK_SNP_Q + 1),
  localparam int RSP_CRD_W = $clog2(LNK_RSP_Q + 1),
  localparam int DAT_CRD_W = $clog2(LNK_DAT_Q + 1)
) (
  input logic           i_clk,
  input logic           i_rst_n,
  input logic           i_peer_lost,
  input logic     [3:0] i_oq_vld,
  input logic           i_crd_vld,
  input rw_lcrd_t       i_crd,
  input logic     [3:0] o_pk_vld,
  input logic           i_pk_rdy,

  // Arbiter state for the induction invariants
  input logic [          3:0]            q_vld,
  input logic [          3:0][CNT_W-1:0] q_count,
  input logic [REQ_CRD_W-1:0]            crd_req_r,
  input logic [SNP_CRD_W-1:0]            crd_snp_r,
  input logic [RSP_CRD_W-1:0]            crd_rsp_r,
  input logic [DAT_CRD_W-1:0]            crd_dat_r,
  input logic [ STARVE_W-1:0]            starve_r,
  input logic [    SEQ_W-1:0]            dat_live,
  input logic [    SEQ_W-1:0]            snp_ahead,
  input logic                            snp_clear
);

  localparam int N_VC = 4;
  localparam int STARVE_LIMIT = 8;
  localparam int VC_CAP[N_VC] = '{LNK_REQ_Q, LNK_SNP_Q, LNK_RSP_Q, LNK_DAT_Q};
  localparam int CRD_W = $clog2(LNK_Q_MAX + 1) + 1;
  localparam int WAIT_W = $clog2(STARVE_LIMIT + OUT_Q + 4);

  // Fair cycles a head may wait without leaving: none for responses and
  // data, STARVE_LIMIT lost flits for a request, and for a snoop every data
  // header queued ahead of it plus one lost flit
  localparam int WAIT_LIMIT[N_VC] = '{STARVE_LIMIT, OUT_Q + 1, 0, 0};

  typedef logic [CRD_W-1:0] crd_t;
  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [WAIT_W-1:0] wait_t;

  // ---------------------------------------------------------------------------
  // Queue counts and credits
  // ---------------------------------------------------------------------------

  logic [N_VC-1:0] pop;
  cnt_t [N_VC-1:0] count_r;
  crd_t [N_VC-1:0] crd_r;
  crd_t [N_VC-1:0] ret;
  logic            lost_r;

  assign pop = i_pk_rdy ? o_pk_vld : '0;

  always_comb begin
    for (int v = 0; v < N_VC; v++) begin
      ret[v] = i_crd_vld ? crd_t'(i_crd[v*LCRD_W+:LCRD_W]) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= 1'b0;
      for (int v = 0; v < N_VC; v++) begin
        count_r[v] <= '0;
        crd_r[v]   <= crd_t'(VC_CAP[v]);
      end
    end else begin
      lost_r <= i_peer_lost;
      for (int v = 0; v < N_VC; v++) begin
        count_r[v] <= count_r[v] + cnt_t'(i_oq_vld[v]) - cnt_t'(pop[v]);
        if (!i_peer_lost) begin
          crd_r[v] <= crd_r[v] + ret[v] - crd_t'(pop[v]);
        end
      end
    end
  end

  // Arbiter credits, widened to the model's
  crd_t [N_VC-1:0] vca_crd;

  assign vca_crd = {crd_t'(crd_dat_r), crd_t'(crd_rsp_r), crd_t'(crd_snp_r), crd_t'(crd_req_r)};

  // ---------------------------------------------------------------------------
  // Fair cycles
  // ---------------------------------------------------------------------------

  // A cycle is fair for a VC when the link takes a flit and the VC holds a
  // credit. A snoop also needs a credit on the data VC while data headers
  // are queued, because it may wait behind them. Every other cycle is owed
  // to the link, which is assumed to take flits and return credits in the
  // end, so a bound on fair cycles is a bound on cycles under that fairness.
  logic [N_VC-1:0] fair;
  logic            dat_blocked;

  assign dat_blocked = (count_r[VC_DAT] != '0) && (crd_r[VC_DAT] == '0);

  always_comb begin
    for (int v = 0; v < N_VC; v++) begin
      fair[v] = i_pk_rdy && (i_peer_lost || (crd_r[v] != '0));
    end
    fair[VC_SNP] = fair[VC_SNP] && (i_peer_lost || !dat_blocked);
  end

  // ---------------------------------------------------------------------------
  // Head waits
  // ---------------------------------------------------------------------------

  wait_t [N_VC-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int v = 0; v < N_VC; v++) begin
        if ((count_r[v] == '0) || pop[v]) begin
          wait_r[v] <= '0;
        end else if (fair[v] && (int'(wait_r[v]) <= WAIT_LIMIT[v])) begin
          wait_r[v] <= wait_r[v] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snoop flits lost while clear
  // ---------------------------------------------------------------------------

  // Set when the head snoop is clear of data, has a fair cycle and still
  // stays, which the arbiter allows once a wait
  logic snp_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_lost_r <= 1'b0;
    end else if ((count_r[VC_SNP] == '0) || pop[VC_SNP]) begin
      snp_lost_r <= 1'b0;
    end else if (fair[VC_SNP] && snp_clear) begin
      snp_lost_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine and peer rules
  // ---------------------------------------------------------------------------

  for (genvar v = 0; v < N_VC; v++) begin : g_rule
    m_live_push_room :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_oq_vld[v] || (int'(count_r[v]) < OUT_Q)));

    m_live_crd_owed :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_peer_lost || (int'(crd_r[v]) + int'(ret[v]) <= VC_CAP[v])));
  end

  m_live_lost_sticky :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!lost_r || i_peer_lost));

  // ---------------------------------------------------------------------------
  // Bounded response
  // ---------------------------------------------------------------------------

  for (genvar v = 0; v < N_VC; v++) begin : g_live
    a_live_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(wait_r[v]) <= WAIT_LIMIT[v]));
  end

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------

  // The arbiter's queues and credits follow the model
  for (genvar v = 0; v < N_VC; v++) begin : g_inv
    a_inv_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((q_count[v] == count_r[v]) && (int'(count_r[v]) <= OUT_Q) && (q_vld[v] == (count_r[v] != '0))));

    a_inv_crd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((vca_crd[v] == crd_r[v]) && (int'(crd_r[v]) <= VC_CAP[v])));

    // A head waits only once it holds a credit, and credits fall only
    // when it leaves
    a_inv_wait_crd :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((wait_r[v] == '0) || ((count_r[v] != '0) && (crd_r[v] != '0))));
  end

  a_inv_dat_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dat_live == SEQ_W'(count_r[VC_DAT])));

  // Every fair cycle that a request head waits is a flit counted as lost
  a_inv_req_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((int'(wait_r[VC_REQ]) <= int'(starve_r)) && (int'(starve_r) <= STARVE_LIMIT)));

  // A waiting snoop head takes one data header off its mark in each fair
  // cycle, so the mark plus the wait stays within the data queue. After a
  // flit lost while clear the starve count stays zero, so no second flit is
  // lost. A mark that has aliased past OUT_Q never re-enters the window of
  // queued data, and any other may be entered again by pushes alone.
  a_inv_snp_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((wait_r[VC_SNP] == '0) && !snp_lost_r ||
     !snp_lost_r && (snp_ahead <= dat_live) && (int'(snp_ahead) + int'(wait_r[VC_SNP]) <= OUT_Q) ||
     snp_lost_r && (wait_r[VC_SNP] != '0) && (starve_r == '0) &&
     ((int'(snp_ahead) > OUT_Q) || (int'(snp_ahead) + int'(wait_r[VC_SNP]) <= OUT_Q + 1))));

`ifdef FORMAL
  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule

// =============================================================================
// rw_vca_live_prop.sv
// Bounded response of every VC under a fair link
// =============================================================================

module rw_vca_live_prop
  import rw_cfg_pkg::*;
  import rw_pkg::*;
(
  input logic           i_clk,
  input logic           i_rst_n,
  input logic           i_peer_lost,
  input logic     [3:0] i_oq_vld,
  input logic           i_crd_vld,
  input rw_lcrd_t       i_crd,
  input logic     [3:0] o_pk_vld,
  input logic           i_pk_rdy
);

  localparam int N_VC = 4;
  localparam int STARVE_LIMIT = 8;
  localparam int VC_CAP[N_VC] = '{LNK_REQ_Q, LNK_SNP_Q, LNK_RSP_Q, LNK_DAT_Q};
  localparam int CRD_W = $clog2(LNK_Q_MAX + 1) + 1;
  localparam int CNT_W = $clog2(OUT_Q + 1);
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

`ifdef FORMAL
  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule

// =============================================================================
// rw_vca_prop.sv
// VC credit, priority, starvation and snoop order checks
// =============================================================================

module rw_vca_prop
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
  localparam int LOST_W = $clog2(STARVE_LIMIT + 2);

  typedef logic [CRD_W-1:0] crd_t;
  typedef logic [CNT_W-1:0] cnt_t;

  function automatic int count_ones(logic [N_VC-1:0] vec);
    count_ones = 0;
    for (int v = 0; v < N_VC; v++) begin
      count_ones += int'(vec[v]);
    end
  endfunction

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
  // Data headers ahead of each queued snoop
  // ---------------------------------------------------------------------------

  // Entry 0 belongs to the oldest snoop. Each entry counts the data headers
  // pushed before its snoop and not yet taken.
  cnt_t [OUT_Q-1:0] ahead_r;
  cnt_t             ahead_new;
  cnt_t             snp_tail;

  assign ahead_new = count_r[VC_DAT] + cnt_t'(i_oq_vld[VC_DAT]) - cnt_t'(pop[VC_DAT]);
  assign snp_tail  = count_r[VC_SNP] - cnt_t'(pop[VC_SNP]);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < OUT_Q; i++) begin
      cnt_t kept;
      kept = (pop[VC_SNP] && (i < OUT_Q - 1)) ? ahead_r[i+1] : ahead_r[i];
      if (pop[VC_DAT] && (kept != '0)) begin
        kept = kept - 1'b1;
      end
      if (i_oq_vld[VC_SNP] && (cnt_t'(i) == snp_tail)) begin
        kept = ahead_new;
      end
      ahead_r[i] <= kept;
    end
  end

  // ---------------------------------------------------------------------------
  // Eligible VCs
  // ---------------------------------------------------------------------------

  logic [N_VC-1:0] ready;

  always_comb begin
    for (int v = 0; v < N_VC; v++) begin
      ready[v] = (count_r[v] != '0) && (crd_r[v] != '0);
    end
    ready[VC_SNP] = ready[VC_SNP] && (ahead_r[0] == '0);
  end

  // ---------------------------------------------------------------------------
  // Flits lost in a row
  // ---------------------------------------------------------------------------

  logic              taken;
  logic [LOST_W-1:0] req_lost_r;
  logic [LOST_W-1:0] snp_lost_r;

  assign taken = i_pk_rdy && (o_pk_vld != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_lost_r <= '0;
      snp_lost_r <= '0;
    end else if (taken) begin
      req_lost_r <= (ready[VC_REQ] && !o_pk_vld[VC_REQ]) ? req_lost_r + 1'b1 : '0;
      snp_lost_r <= (ready[VC_SNP] && !o_pk_vld[VC_SNP]) ? snp_lost_r + 1'b1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine and peer rules
  // ---------------------------------------------------------------------------

  for (genvar v = 0; v < N_VC; v++) begin : g_rule
    m_push_room :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_oq_vld[v] || (int'(count_r[v]) < OUT_Q)));

    // The peer returns only credits for headers it has been sent
    m_crd_owed :
    assume property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_peer_lost || (int'(crd_r[v]) + int'(ret[v]) <= VC_CAP[v])));
  end

  m_lost_sticky :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (!lost_r || i_peer_lost));

  // ---------------------------------------------------------------------------
  // Offers
  // ---------------------------------------------------------------------------

  // Only a queued header with a credit is offered, and a snoop only after
  // the data headers pushed before it
  a_offer_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_peer_lost || ((o_pk_vld & ~ready) == '0)));

  a_drain_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_peer_lost || (o_pk_vld == {(count_r[3] != '0), (count_r[2] != '0),
                                   (count_r[1] != '0), (count_r[0] != '0)})));

  // Three slots are filled whenever three VCs can send
  a_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_peer_lost || (count_ones(
      o_pk_vld
  ) == ((count_ones(
      ready
  ) > 3) ? 3 : count_ones(
      ready
  )))));

  // Responses and data are never left out
  a_rsp_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_peer_lost || ((!ready[VC_RSP] || o_pk_vld[VC_RSP]) && (!ready[VC_DAT] || o_pk_vld[VC_DAT]))));

  // A request loses at most STARVE_LIMIT flits in a row, a snoop one
  a_req_starve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(req_lost_r) <= STARVE_LIMIT));

  a_snp_starve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (int'(snp_lost_r) <= 1));

`ifdef FORMAL
  rw_fv_reset u_reset (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n)
  );
`endif

endmodule

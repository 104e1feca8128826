// =============================================================================
// rw_ccb_live_prop.sv
// Bounded response of every allocated tracker
// =============================================================================

module rw_ccb_live_prop
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_csr_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_psel,
    input logic           i_penable,
    input logic           i_pwrite,
    input logic    [11:0] i_paddr,
    input logic    [31:0] i_pwdata,
    input logic           o_pready,
    input logic           o_trc_vld,
    // The checks read a few fields of the record
    /* verilator lint_off UNUSEDSIGNAL */
    input rw_trc_t        o_trc
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Timeout window past the limit (interface specification, section 7.2)
  localparam int OTRK_SLACK = N_OTRK * TO_ENTRY_CYCLES + TO_COMMIT_CYCLES;
  // A pass longer than the stamp range can pass a wrapped age by once
  localparam int STAMP_WRAP = 2 ** EPOCH_W;
  localparam int ITRK_SLACK = (N_ITRK + N_SNP_OUT + N_SNP_IN) * TO_ENTRY_CYCLES + TO_COMMIT_CYCLES;
  localparam int AGE_W = 32;

  typedef logic [AGE_W-1:0] age_t;

  // ---------------------------------------------------------------------------
  // Timeout settings
  // ---------------------------------------------------------------------------

  // Shadowed from the register writes on APB, from their reset values
  logic        apb_wr;
  logic [15:0] epoch_r;
  logic [ 3:0] limit_r;
  logic        en_r;
  logic        tbl_vld_r;
  logic        restart;
  logic        armed;
  age_t        limit_wait;

  assign apb_wr = i_psel && i_penable && i_pwrite && o_pready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r   <= 16'h1000;
      limit_r   <= 4'hF;
      en_r      <= 1'b0;
      tbl_vld_r <= 1'b0;
    end else if (apb_wr) begin
      if (i_paddr == REG_TO_EPOCH) begin
        epoch_r <= i_pwdata[15:0];
      end
      if (i_paddr == REG_TO_LIMIT) begin
        limit_r <= i_pwdata[TO_LIMIT_TO_LSB+:4];
      end
      if (i_paddr == REG_CTRL) begin
        en_r      <= i_pwdata[CTRL_EN_LSB];
        tbl_vld_r <= i_pwdata[CTRL_TBL_VLD_LSB];
      end
    end
  end

  // A settings write restarts every wait, because the new limit applies
  // from then on. So does a stopped engine, which takes no timeout event.
  assign restart = apb_wr && (i_paddr inside {REG_TO_EPOCH, REG_TO_LIMIT, REG_CTRL});
  assign armed = en_r && tbl_vld_r && (epoch_r != '0) && (limit_r != '0);
  assign limit_wait = age_t'(limit_r) * age_t'(epoch_r);

  // Each tracker's bound, which its wait count saturates just past
  age_t bound[N_TRK];

  for (genvar t = 0; t < N_TRK; t++) begin : g_bound
    localparam int SLACK = (t < ITRK_BASE) ? OTRK_SLACK : ITRK_SLACK;
    age_t wrap_wait;

    assign wrap_wait = (age_t'(epoch_r) * age_t'(STAMP_WRAP - int'(limit_r)) <= age_t'(SLACK)) ?
        age_t'(STAMP_WRAP) * age_t'(epoch_r) : '0;
    assign bound[t] = limit_wait + wrap_wait + age_t'(SLACK);
  end

  // ---------------------------------------------------------------------------
  // Waits
  // ---------------------------------------------------------------------------

  // Cycles since each allocated tracker's last transition. A tracker whose
  // timeout was taken waits on its late answer, which only a fair peer or
  // home bounds, so it is excused until its next transition.
  logic      commit;
  rw_ecode_e code;
  logic      timeout;

  assign commit  = o_trc_vld && !o_trc.frel;
  assign code    = rw_ecode_e'(o_trc.tidx[ECODE_W-1:0]);
  assign timeout = (code == EV_H_TIMEOUT) || (code == EV_A_TIMEOUT);

  logic [N_TRK-1:0] held_r;
  logic [N_TRK-1:0] excused_r;
  age_t             wait_r    [N_TRK];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r    <= '0;
      excused_r <= '0;
      for (int t = 0; t < N_TRK; t++) begin
        wait_r[t] <= '0;
      end
    end else begin
      for (int t = 0; t < N_TRK; t++) begin
        logic moved;
        logic hold;
        moved = commit && (int'(o_trc.trk) == t);
        hold  = commit && o_trc.tent.t_hold && o_trc.holder_vld && (int'(o_trc.holder) == t);
        if (restart || !armed || moved || hold || !held_r[t]) begin
          wait_r[t] <= '0;
        end else if (wait_r[t] <= bound[t]) begin
          wait_r[t] <= wait_r[t] + 1'b1;
        end
        if (moved) begin
          excused_r[t] <= timeout && !o_trc.trk_free;
        end
        if (moved && o_trc.trk_alloc) begin
          held_r[t] <= 1'b1;
        end
        if (moved && o_trc.trk_free) begin
          held_r[t] <= 1'b0;
        end
        if (o_trc_vld && o_trc.rel_vld && (int'(o_trc.rel_trk) == t)) begin
          held_r[t]    <= 1'b0;
          excused_r[t] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bounded response
  // ---------------------------------------------------------------------------

  for (genvar t = 0; t < N_TRK; t++) begin : g_live
    a_live_trk :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (excused_r[t] || (wait_r[t] <= bound[t])));
  end

endmodule

// =============================================================================
// rw_cfl_list.sv
// Retry-list job queue and list register files
// =============================================================================

module rw_cfl_list
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_cfl_pkg::*;
  import rw_ram_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Jobs of the commit and of the fast release
  input  logic    i_op_vld,
  input  rw_job_t i_op_job,
  input  logic    i_frel_vld,
  input  rw_job_t i_frel_job,
  output logic    o_busy,

  // Lock pass to the oldest waiter
  output logic    o_pass_vld,
  output rw_trk_t o_pass_trk,
  output rw_trk_t o_pass_head,
  output logic    o_pass_more
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int N = N_TRK;
  localparam int JOB_Q = 2;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  rw_job_t [JOB_Q-1:0] job_q_r;
  rw_job_t [JOB_Q-1:0] job_q_nxt;
  logic    [      1:0] job_cnt_r;
  logic    [      1:0] job_cnt_nxt;
  logic                ex_vld_r;
  rw_job_t             ex_r;
  logic                next_wr_r;
  rw_trk_t             next_wr_addr_r;
  rw_trk_t             next_wr_data_r;
  logic                tail_wr_r;
  rw_trk_t             tail_wr_addr_r;
  rw_trk_t             tail_wr_data_r;
  logic                next_fwd_r;
  rw_trk_t             next_fwd_data_r;
  logic                tail_fwd_r;
  rw_trk_t             tail_fwd_data_r;

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------

  // The head job reads both lists at its holder in the cycle after it is
  // queued, from the queue register
  logic                job_rd;
  logic    [      1:0] job_left;

  assign job_rd   = job_cnt_r != 2'd0;
  assign job_left = job_cnt_r - {1'b0, job_rd};

  always_comb begin
    job_q_nxt = job_q_r;
    if (job_rd) begin
      job_q_nxt[0] = job_q_r[1];
    end
    if (i_op_vld && i_frel_vld) begin
      job_q_nxt[job_left[0]]      = i_op_job;
      job_q_nxt[job_left[0]+1'b1] = i_frel_job;
    end else if (i_op_vld) begin
      job_q_nxt[job_left[0]] = i_op_job;
    end else if (i_frel_vld) begin
      job_q_nxt[job_left[0]] = i_frel_job;
    end
    job_cnt_nxt = job_left + {1'b0, i_op_vld} + {1'b0, i_frel_vld};
  end

  // A fast release waits while a job is queued, so the queue never holds
  // more than a commit job and a release job
  assign o_busy = job_cnt_r != 2'd0;

  // ---------------------------------------------------------------------------
  // List files
  // ---------------------------------------------------------------------------

  rw_trk_t next_rd_word;
  rw_trk_t tail_rd_word;

  rw_ram_1r1w #(
    .DEPTH(N),
    .WIDTH(TRK_IDX_W),
    .STORE(STORE_MACRO)
  ) u_next (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_re   (job_rd),
    .i_raddr(job_q_r[0].head),
    .o_rdata(next_rd_word),
    .i_we   (next_wr_r),
    .i_waddr(next_wr_addr_r),
    .i_wdata(next_wr_data_r)
  );

  rw_ram_1r1w #(
    .DEPTH(N),
    .WIDTH(TRK_IDX_W),
    .STORE(STORE_MACRO)
  ) u_tail (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_re   (job_rd),
    .i_raddr(job_q_r[0].head),
    .o_rdata(tail_rd_word),
    .i_we   (tail_wr_r),
    .i_waddr(tail_wr_addr_r),
    .i_wdata(tail_wr_data_r)
  );

  rw_trk_t ex_next;
  rw_trk_t ex_tail;

  assign ex_next = next_fwd_r ? next_fwd_data_r : next_rd_word;
  assign ex_tail = tail_fwd_r ? tail_fwd_data_r : tail_rd_word;

  // ---------------------------------------------------------------------------
  // Job effects
  // ---------------------------------------------------------------------------

  logic    next_wr_nxt;
  rw_trk_t next_wr_addr_nxt;
  rw_trk_t next_wr_data_nxt;
  logic    tail_wr_nxt;
  rw_trk_t tail_wr_addr_nxt;
  rw_trk_t tail_wr_data_nxt;

  assign o_pass_vld  = ex_vld_r & (ex_r.kind == JOB_PASS);
  assign o_pass_trk  = ex_next;
  assign o_pass_head = ex_r.head;
  assign o_pass_more = ex_next != ex_tail;

  always_comb begin
    next_wr_nxt      = 1'b0;
    next_wr_addr_nxt = ex_r.head;
    next_wr_data_nxt = ex_r.other;
    tail_wr_nxt      = ex_vld_r;
    tail_wr_addr_nxt = ex_r.head;
    tail_wr_data_nxt = ex_r.other;
    case (ex_r.kind)
      JOB_WAIT: begin
        next_wr_nxt      = ex_vld_r;
        next_wr_addr_nxt = ex_r.queued ? ex_tail : ex_r.head;
      end
      JOB_PASS: begin
        tail_wr_addr_nxt = ex_next;
        tail_wr_data_nxt = ex_tail;
      end
      JOB_CLAIM: begin
        next_wr_nxt      = ex_vld_r;
        next_wr_addr_nxt = ex_r.other;
        next_wr_data_nxt = ex_r.head;
        tail_wr_addr_nxt = ex_r.other;
        tail_wr_data_nxt = ex_r.queued ? ex_tail : ex_r.head;
      end
      default: begin
        next_wr_nxt      = ex_vld_r;
        next_wr_addr_nxt = ex_r.other;
        next_wr_data_nxt = ex_next;
        tail_wr_addr_nxt = ex_r.other;
        tail_wr_data_nxt = ex_tail;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Bypass
  // ---------------------------------------------------------------------------

  // A read takes the word that the job ahead of it writes in the next cycle,
  // or else the word being written in the same cycle
  logic    next_new;
  logic    tail_new;
  logic    next_fwd_nxt;
  logic    tail_fwd_nxt;
  rw_trk_t next_fwd_data_nxt;
  rw_trk_t tail_fwd_data_nxt;

  assign next_new = next_wr_nxt & (next_wr_addr_nxt == job_q_r[0].head);
  assign tail_new = tail_wr_nxt & (tail_wr_addr_nxt == job_q_r[0].head);
  assign next_fwd_nxt = job_rd & (next_new | (next_wr_r & (next_wr_addr_r == job_q_r[0].head)));
  assign tail_fwd_nxt = job_rd & (tail_new | (tail_wr_r & (tail_wr_addr_r == job_q_r[0].head)));
  assign next_fwd_data_nxt = next_new ? next_wr_data_nxt : next_wr_data_r;
  assign tail_fwd_data_nxt = tail_new ? tail_wr_data_nxt : tail_wr_data_r;

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  // Jobs and list words are only read behind a job valid bit, so they are
  // not reset
  always_ff @(posedge i_clk) begin
    job_q_r         <= job_q_nxt;
    ex_r            <= job_q_r[0];
    next_wr_addr_r  <= next_wr_addr_nxt;
    next_wr_data_r  <= next_wr_data_nxt;
    tail_wr_addr_r  <= tail_wr_addr_nxt;
    tail_wr_data_r  <= tail_wr_data_nxt;
    next_fwd_data_r <= next_fwd_data_nxt;
    tail_fwd_data_r <= tail_fwd_data_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_cnt_r  <= '0;
      ex_vld_r   <= 1'b0;
      next_wr_r  <= 1'b0;
      tail_wr_r  <= 1'b0;
      next_fwd_r <= 1'b0;
      tail_fwd_r <= 1'b0;
    end else begin
      job_cnt_r  <= job_cnt_nxt;
      ex_vld_r   <= job_rd;
      next_wr_r  <= next_wr_nxt;
      tail_wr_r  <= tail_wr_nxt;
      next_fwd_r <= next_fwd_nxt;
      tail_fwd_r <= tail_fwd_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(job_left) + int'(i_op_vld) + int'(i_frel_vld)) <= JOB_Q);
`endif

endmodule

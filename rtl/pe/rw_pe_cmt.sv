// =============================================================================
// rw_pe_cmt.sv
// Engine commit stage and trace record
// =============================================================================

module rw_pe_cmt
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_pe_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_cmt_vld,
  input rw_pe_cmt_t i_cmt,

  // Trace fields of the commit, fast release records and trace
`ifdef RW_TRACE
  input  rw_pe_trc_t i_cmt_trc,
  input  logic       i_rel_vld,
  input  rw_trk_t    i_rel_trk,
  output logic       o_trc_vld,
  output rw_trc_t    o_trc,
`endif

  // Interlock views
  output rw_pe_tag_t o_cmt_tag,
  output rw_pe_tag_t o_done_tag,

  // Trackers
  output logic        o_trk_wr_vld,
  output rw_trk_t     o_trk_wr_trk,
  output rw_trk_ent_t o_trk_wr_ent,
  output logic        o_trk_st_vld,
  output rw_trk_t     o_trk_st_trk,
  output rw_state_t   o_trk_st_state,
  output rw_frel_e    o_trk_st_frel,
  output logic        o_trk_free_vld,
  output rw_trk_t     o_trk_free_trk,
  output logic        o_trk_ret_vld,
  output rw_trk_t     o_trk_ret_trk,
  output logic        o_arr_clr_vld,
  output rw_trk_t     o_arr_clr_trk,

  // Conflict unit
  output logic     o_cfl_vld,
  output rw_trk_t  o_cfl_trk,
  output rw_addr_t o_cfl_addr,
  output logic     o_cfl_ins,
  output logic     o_cfl_ins_holder,
  output logic     o_cfl_wait,
  output logic     o_cfl_park,
  output logic     o_cfl_park_line,
  output logic     o_cfl_park_run,
  output rw_trk_t  o_cfl_on_trk,
  output logic     o_cfl_rel,
  output logic     o_cfl_wkp,
  output logic     o_cfl_resend,
  output logic     o_cfl_moved,
  output logic     o_cfl_claim,

  // Snoop filter
  output logic      o_sf_wr_vld,
  output rw_set_t   o_sf_wr_set,
  output rw_way_t   o_sf_wr_way,
  output rw_sfway_t o_sf_wr_ent,

  // Slots
  output logic     [1:0] o_slot_free_vld,
  output rw_slot_t [1:0] o_slot_free_id,

  // Output queues
  output logic     [N_OQ-1:0] o_oq_vld,
  output rw_omsg_t [N_OQ-1:0] o_oq_msg,

  // Error log
  output logic           o_err_vld,
  output logic     [3:0] o_err_code,
  output rw_tidx_t       o_err_tidx,
  output rw_trk_t        o_err_trk,
  output rw_addr_t       o_err_addr
);

  // ---------------------------------------------------------------------------
  // Commit and done registers
  // ---------------------------------------------------------------------------

  rw_pe_cmt_t cmt_r;
  logic       cmt_vld_r;
  rw_pe_tag_t done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmt_vld_r  <= 1'b0;
      done_r.vld <= 1'b0;
    end else begin
      cmt_vld_r  <= i_cmt_vld;
      done_r.vld <= cmt_vld_r;
    end
  end

  // The arrival clear takes a valid flop of its own, because the commit
  // valid fans out to every write port and this port has the smallest share
  logic arr_clr_vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arr_clr_vld_r <= 1'b0;
    end else begin
      arr_clr_vld_r <= i_cmt_vld && i_cmt.arr_clr;
    end
  end

  // The tracker free and return ports take a register of their own, because
  // the commit tracker register also drives the other commit ports and the
  // interlock compares, and these ports have the smallest share. It is
  // reset, which the commit register is not, so that synthesis keeps it
  // apart from that register.
  rw_trk_t bank_trk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_trk_r <= '0;
    end else begin
      bank_trk_r <= i_cmt.trk;
    end
  end

  always_ff @(posedge i_clk) begin
    cmt_r             <= i_cmt;
    done_r.trk_vld    <= cmt_r.trk_vld;
    done_r.trk        <= cmt_r.trk;
    done_r.line       <= cmt_r.line;
    done_r.agent      <= cmt_r.agent;
    done_r.holder_vld <= cmt_r.holder_vld;
    done_r.holder     <= cmt_r.holder;
  end

  assign o_cmt_tag.vld        = cmt_vld_r;
  assign o_cmt_tag.trk_vld    = cmt_r.trk_vld;
  assign o_cmt_tag.trk        = cmt_r.trk;
  assign o_cmt_tag.line       = cmt_r.line;
  assign o_cmt_tag.agent      = cmt_r.agent;
  assign o_cmt_tag.holder_vld = cmt_r.holder_vld;
  assign o_cmt_tag.holder     = cmt_r.holder;
  assign o_done_tag           = done_r;

  // ---------------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------------

  assign o_trk_wr_vld         = cmt_vld_r && cmt_r.trk_wr;
  assign o_trk_wr_trk         = cmt_r.wr_trk;
  assign o_trk_wr_ent         = cmt_r.ent;
  assign o_trk_st_vld         = cmt_vld_r && cmt_r.st_vld;
  assign o_trk_st_trk         = cmt_r.st_trk;
  assign o_trk_st_state       = cmt_r.st_state;
  assign o_trk_st_frel        = cmt_r.st_frel;
  assign o_trk_free_vld       = cmt_vld_r && cmt_r.trk_free;
  assign o_trk_free_trk       = bank_trk_r;
  assign o_trk_ret_vld        = cmt_vld_r && cmt_r.trk_ret;
  assign o_trk_ret_trk        = bank_trk_r;

  // Every link response or data header that the engine takes clears its
  // tracker's flag, also on a row that is not valid or writes no state
  assign o_arr_clr_vld        = arr_clr_vld_r;
  assign o_arr_clr_trk        = cmt_r.trk;

  // ---------------------------------------------------------------------------
  // Conflict unit and filter
  // ---------------------------------------------------------------------------

  assign o_cfl_vld            = cmt_vld_r && cmt_r.cfl_vld;
  assign o_cfl_trk            = cmt_r.trk;
  assign o_cfl_addr           = cmt_r.line;
  assign o_cfl_ins            = cmt_r.cfl_ins || cmt_r.cfl_lock;
  assign o_cfl_ins_holder     = cmt_r.cfl_ins_holder || cmt_r.cfl_lock;
  assign o_cfl_wait           = cmt_r.cfl_wait;
  assign o_cfl_park           = cmt_r.cfl_park;
  assign o_cfl_park_line      = cmt_r.cfl_park_line;
  assign o_cfl_park_run       = cmt_r.cfl_park_run;
  assign o_cfl_on_trk         = cmt_r.cfl_on;
  assign o_cfl_rel            = cmt_r.cfl_rel;
  assign o_cfl_wkp            = cmt_r.cfl_wkp;
  assign o_cfl_resend         = cmt_r.cfl_resend;
  assign o_cfl_moved          = cmt_r.cfl_moved;
  assign o_cfl_claim          = cmt_r.cfl_claim;

  assign o_sf_wr_vld          = cmt_vld_r && cmt_r.sf_wr;
  assign o_sf_wr_set          = addr_set(cmt_r.line);
  assign o_sf_wr_way          = cmt_r.sf_way;
  assign o_sf_wr_ent          = cmt_r.sf_new;

  assign o_slot_free_vld      = cmt_vld_r ? cmt_r.slot_free : 2'b00;
  assign o_slot_free_id       = cmt_r.slot_free_id;

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------

  // Each queue port carries only the fields that its messages can set

  logic     [N_OQ-1:0] hit_m0;
  logic     [N_OQ-1:0] hit_m1;
  logic     [N_OQ-1:0] hit_bi;
  rw_omsg_t [N_OQ-1:0] oq_msg;

  always_comb begin
    for (int q = 0; q < N_OQ; q++) begin
      hit_m0[q]   = cmt_vld_r && cmt_r.m0_vld && (int'(cmt_r.m0.dst) == q + 1);
      hit_m1[q]   = cmt_vld_r && cmt_r.m1_vld && (int'(cmt_r.m1.dst) == q + 1);
      hit_bi[q]   = cmt_vld_r && cmt_r.bi_vld && (q == OQ_IDX_LNK_SNP);
      o_oq_vld[q] = hit_m0[q] || hit_m1[q] || hit_bi[q];
      if (hit_m1[q]) begin
        oq_msg[q] = cmt_r.m1;
      end else if (hit_bi[q]) begin
        oq_msg[q] = cmt_r.bi;
      end else begin
        oq_msg[q] = cmt_r.m0;
      end
      o_oq_msg[q] = queue_fields(oq_msg[q], rw_oq_e'(q + 1));
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  assign o_err_vld  = cmt_vld_r && cmt_r.err_vld;
  assign o_err_code = cmt_r.err_code;
  assign o_err_tidx = cmt_r.tidx;
  assign o_err_trk  = cmt_r.trk;
  assign o_err_addr = cmt_r.line;

  // ---------------------------------------------------------------------------
  // Trace record
  // ---------------------------------------------------------------------------

`ifdef RW_TRACE
  rw_pe_trc_t        trc_r;
  logic              rec_vld;
  logic       [31:0] seq_r;

  always_ff @(posedge i_clk) begin
    trc_r <= i_cmt_trc;
  end

  // A fast release rides in the record of the commit of the same cycle and is
  // applied after it, or makes a record of its own
  assign rec_vld = cmt_vld_r || i_rel_vld;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
    end else if (rec_vld) begin
      seq_r <= seq_r + 32'd1;
    end
  end

  assign o_trc_vld = rec_vld;

  always_comb begin
    o_trc         = '0;
    o_trc.seq     = seq_r;
    o_trc.rel_vld = i_rel_vld;
    o_trc.rel_trk = i_rel_trk;
    if (!cmt_vld_r) begin
      o_trc.trk  = i_rel_trk;
      o_trc.frel = 1'b1;
    end else begin
      o_trc.trk         = cmt_r.trk;
      o_trc.holder      = cmt_r.holder;
      o_trc.holder_vld  = cmt_r.holder_vld;
      o_trc.tidx        = cmt_r.tidx;
      o_trc.tent        = trc_r.tent;
      o_trc.addr        = cmt_r.line;
      o_trc.sf_wr       = cmt_r.sf_wr;
      o_trc.sf_set      = addr_set(cmt_r.line);
      o_trc.sf_way      = cmt_r.sf_way;
      o_trc.sf_old      = trc_r.sf_old;
      o_trc.sf_old_vld  = trc_r.sf_old_vld;
      o_trc.sf_new      = cmt_r.sf_new;
      o_trc.trk_alloc   = cmt_r.cfl_ins;
      o_trc.trk_free    = cmt_r.trk_free;
      o_trc.slot_alloc  = trc_r.slot_alloc;
      o_trc.slot        = trc_r.slot;
      o_trc.slot_free   = trc_r.slot_row_free;
      o_trc.slot_freed  = trc_r.slot_freed;
      o_trc.vslot_alloc = trc_r.vslot_alloc;
      o_trc.vslot       = trc_r.vslot;
      o_trc.vslot_free  = trc_r.vslot_row_free;
      o_trc.vslot_freed = trc_r.vslot_freed;
      o_trc.bad_row     = trc_r.bad_row;
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Each queue takes at most one message a cycle
  a_queue_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (hit_m0 & hit_m1) == '0 && (hit_m0 & hit_bi) == '0 && (hit_m1 & hit_bi) == '0);

  // No push loses a field to its queue's view
  logic [N_OQ-1:0] oq_whole;

  always_comb begin
    for (int q = 0; q < N_OQ; q++) begin
      oq_whole[q] = !o_oq_vld[q] || (o_oq_msg[q] == oq_msg[q]);
    end
  end

  a_queue_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &oq_whole);

  a_free_or_ret :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_trk_free_vld && o_trk_ret_vld));

  a_slot_frees_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    &o_slot_free_vld |-> o_slot_free_id[0] != o_slot_free_id[1]);

`ifdef RW_TRACE
  // A release never names the tracker of the commit it rides with
  a_rel_not_cmt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cmt_vld_r && i_rel_vld) |-> (i_rel_trk != cmt_r.trk));
`endif
  a_arr_clr_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arr_clr_vld == (cmt_vld_r && cmt_r.arr_clr));

  a_bank_trk_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_trk_free_vld || o_trk_ret_vld) |-> (bank_trk_r == cmt_r.trk));

  a_no_free_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_slot_free_vld[0] || (o_slot_free_id[0] != NO_SLOT)) &&
    (!o_slot_free_vld[1] || (o_slot_free_id[1] != NO_SLOT)));
`endif

endmodule

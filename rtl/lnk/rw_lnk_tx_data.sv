// =============================================================================
// rw_lnk_tx_data.sv
// Link transmit data lane and data message queue
// =============================================================================

module rw_lnk_tx_data
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter  int MSG_Q = 4,
  localparam int CNT_W = $clog2(MSG_Q + 1)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_peer_lost,

  // Data messages taken from the VC arbiter
  input  logic                 i_push,
  input  rw_lhdr_t             i_hdr,
  input  rw_slot_t             i_lslot,
  input  logic                 i_free,
  input  logic                 i_rel_vld,
  input  logic                 i_hdr_held,
  output logic                 o_room,
  output logic     [CNT_W-1:0] o_count,

  // Data lane
  output logic                  o_tx_dat_vld,
  output logic     [FLIT_W-1:0] o_tx_dat,
  output rw_dtag_t              o_tx_dtag,
  input  logic                  i_tx_dat_rdy,

  // Header of the oldest message whose data has been taken
  output logic     o_hdr_vld,
  output logic     o_hdr_soon,
  output rw_lhdr_t o_hdr,
  output logic     o_hdr_rel_vld,
  input  logic     i_hdr_take,

  // Data buffer beat read, data in the cycle after the grant
  output logic     o_dbr_vld,
  output rw_slot_t o_dbr_slot,
  output logic     o_dbr_beat,
  input  logic     i_dbr_gnt,
  input  rw_beat_t i_dbr_data,
  output logic     o_dbr_free_vld,
  output rw_slot_t o_dbr_free_id
);

  localparam int IDX_W = $clog2(MSG_Q);
  localparam int PTR_W = IDX_W + 1;
  localparam int POS_W = PTR_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [POS_W-1:0] pos_t;

  // A beat position is {message pointer with wrap bit, beat}
  function automatic logic [IDX_W-1:0] pos_idx(pos_t pos);
    pos_idx = IDX_W'(pos >> 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Message queue
  // ---------------------------------------------------------------------------

  // Three positions walk the queue: the next beat to read, the next beat to
  // load into the output register, and the oldest header not yet placed in a
  // flit. A message leaves when its header is placed.
  rw_lhdr_t             hdr_r       [MSG_Q];
  rw_slot_t             lslot_r     [MSG_Q];
  logic                 free_r      [MSG_Q];
  logic                 rel_vld_r   [MSG_Q];
  ptr_t                 wr_ptr_r;
  ptr_t                 hdr_ptr_r;
  pos_t                 issue_pos_r;
  pos_t                 load_pos_r;
  logic     [CNT_W-1:0] count_r;
  logic     [CNT_W-1:0] ready_r;
  logic                 hdr_pop;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      hdr_r[wr_ptr_r[IDX_W-1:0]]     <= i_hdr;
      lslot_r[wr_ptr_r[IDX_W-1:0]]   <= i_lslot;
      free_r[wr_ptr_r[IDX_W-1:0]]    <= i_free;
      rel_vld_r[wr_ptr_r[IDX_W-1:0]] <= i_rel_vld;
    end
  end

  // The lead of the data lane is bounded by the queue, counting a data header
  // that waits in the flit register
  assign o_count = count_r;
  assign o_room  = (32'(count_r) + 32'(i_hdr_held)) < MSG_Q;

  // ---------------------------------------------------------------------------
  // Beat reads
  // ---------------------------------------------------------------------------

  // The next beat is read while the output register may still be full. A
  // returned beat that finds the register full is dropped and read again, so
  // the lane needs no beat storage beyond the register. Reads stop while the
  // link keeps refusing the register.
  rw_slot_t               issue_slot;
  logic                   issue_left;
  logic                   issue_blank;
  logic                   issue_ok;
  logic                   issued;
  logic                   refused_r;

  logic                   flight_r;
  pos_t                   flight_pos_r;
  logic                   flight_blank_r;

  logic                   dat_vld_r;
  logic                   dat_beat_r;
  rw_beat_t               dat_r;
  rw_dtag_t               dat_tag_r;

  logic                   expected;
  logic                   reg_free;
  logic                   load;
  logic                   rewind;
  logic     [LSLOT_W-1:0] load_rslot;
  logic                   load_poison;
  rw_slot_t               load_slot;

  assign issue_slot  = lslot_r[pos_idx(issue_pos_r)];
  assign issue_left  = (issue_pos_r != {wr_ptr_r, 1'b0});
  assign issue_blank = (issue_slot == '1);
  assign issue_ok    = issue_left && !(dat_vld_r && refused_r);
  assign o_dbr_vld   = issue_ok && !issue_blank;
  assign o_dbr_slot  = issue_slot;
  assign o_dbr_beat  = issue_pos_r[0];
  assign issued      = issue_ok && (issue_blank || i_dbr_gnt);

  // Error data names no slot and is sent as two zero beats without a read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r  <= 1'b0;
      refused_r <= 1'b0;
    end else begin
      flight_r  <= issued;
      refused_r <= o_tx_dat_vld && !i_tx_dat_rdy;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issued) begin
      flight_pos_r   <= issue_pos_r;
      flight_blank_r <= issue_blank;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  // After peer loss the register is always free and the beats are dropped,
  // so that slots are still freed and headers still leave the queue
  assign load_rslot  = hdr_r[pos_idx(load_pos_r)].slot;
  assign load_poison = hdr_r[pos_idx(load_pos_r)].poison;
  assign load_slot   = lslot_r[pos_idx(load_pos_r)];
  assign expected    = flight_r && (flight_pos_r == load_pos_r);
  assign reg_free    = !dat_vld_r || i_tx_dat_rdy || i_peer_lost;
  assign load        = expected && reg_free;
  assign rewind      = expected && !reg_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_pos_r <= '0;
      load_pos_r  <= '0;
    end else begin
      if (rewind) begin
        issue_pos_r <= load_pos_r;
      end else if (issued) begin
        issue_pos_r <= issue_pos_r + 1'b1;
      end
      if (load) begin
        load_pos_r <= load_pos_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dat_vld_r <= 1'b0;
    end else if (i_peer_lost) begin
      dat_vld_r <= 1'b0;
    end else if (load) begin
      dat_vld_r <= 1'b1;
    end else if (i_tx_dat_rdy) begin
      dat_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      dat_r            <= flight_blank_r ? '0 : i_dbr_data;
      dat_beat_r       <= load_pos_r[0];
      dat_tag_r.slot   <= load_rslot;
      dat_tag_r.beat   <= load_pos_r[0];
      dat_tag_r.poison <= load_poison;
    end
  end

  // Valid is masked in the first reset cycle, before the flops clear
  assign o_tx_dat_vld = dat_vld_r && !i_peer_lost && i_rst_n;
  assign o_tx_dat     = dat_r;
  assign o_tx_dtag    = dat_tag_r;

  // Slot free once beat 1 can no longer be dropped
  logic     free_vld_r;
  rw_slot_t free_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_vld_r <= 1'b0;
    end else begin
      free_vld_r <= load && load_pos_r[0] && free_r[pos_idx(load_pos_r)] && !flight_blank_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      free_id_r <= load_slot;
    end
  end

  assign o_dbr_free_vld = free_vld_r;
  assign o_dbr_free_id  = free_id_r;

  // ---------------------------------------------------------------------------
  // Headers
  // ---------------------------------------------------------------------------

  // A header is offered once beat 1 of its message has been taken, from the
  // cycle of the take, so the header is always taken in a later cycle
  logic data_done;

  assign data_done = (dat_vld_r && dat_beat_r && (i_tx_dat_rdy || i_peer_lost)) ||
                     (i_peer_lost && load && load_pos_r[0]);
  assign o_hdr_vld = (ready_r != '0) || data_done;
  assign o_hdr_soon = (ready_r != '0) || (dat_vld_r && dat_beat_r);
  assign o_hdr = hdr_r[hdr_ptr_r[IDX_W-1:0]];
  assign o_hdr_rel_vld = rel_vld_r[hdr_ptr_r[IDX_W-1:0]];
  assign hdr_pop = o_hdr_vld && i_hdr_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      hdr_ptr_r <= '0;
      count_r   <= '0;
      ready_r   <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (hdr_pop) begin
        hdr_ptr_r <= hdr_ptr_r + 1'b1;
      end
      count_r <= count_r + CNT_W'(i_push) - CNT_W'(hdr_pop);
      ready_r <= ready_r + CNT_W'(data_done) - CNT_W'(hdr_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  rw_beat_t tx_dat_q;
  rw_dtag_t tx_dtag_q;

  always_ff @(posedge i_clk) begin
    tx_dat_q  <= o_tx_dat;
    tx_dtag_q <= o_tx_dtag;
  end

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(count_r) < MSG_Q));

  a_lead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(count_r) + int'(i_hdr_held)) <= MSG_Q);

  a_dat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_dat_vld && !i_tx_dat_rdy |=> ({o_tx_dat, o_tx_dtag} == {tx_dat_q, tx_dtag_q}) || i_peer_lost);

  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hdr_take |-> o_hdr_vld);

  a_ready_le_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r <= count_r);

  // Loads stay behind the reads, and the reads behind the pushes
  a_load_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pos_t'(issue_pos_r - load_pos_r) <= pos_t'(2)) &&
    (pos_t'({wr_ptr_r, 1'b0} - issue_pos_r) <= pos_t'(2 * MSG_Q)));

  a_flight_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flight_r |-> (pos_t'(flight_pos_r - load_pos_r) <= pos_t'(1)));
`endif

endmodule

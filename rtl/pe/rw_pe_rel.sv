// =============================================================================
// rw_pe_rel.sv
// Fast release of armed trackers
// =============================================================================

module rw_pe_rel
  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_pe_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // Local CompAck at the head of the fabric response source
  input  logic                  i_ack_vld,
  input  logic                  i_ack_trk_vld,
  input  rw_trk_t               i_ack_trk,
  input  rw_ecode_e             i_ack_code,
  input  rw_frel_e  [N_TRK-1:0] i_trk_frel,
  input  logic                  i_ack_popped,
  output logic                  o_ack_claim,
  output logic                  o_ack_pop,

  // Tracker writes of commit
  input logic    i_st_vld,
  input rw_trk_t i_st_trk,
  input logic    i_free_vld,
  input rw_trk_t i_free_trk,

  // Link transmit release
  input  logic    i_lrel_vld,
  input  rw_rel_t i_lrel,
  output logic    o_lrel_pop,

  // Parked CompAck
  output logic     o_park_vld,
  output rw_node_t o_park_node,
  output rw_fid_t  o_park_id,
  input  logic     i_park_rdy,

  // Skid entry to commit, and the list jobs of the conflict unit
  input rw_pe_tag_t [4:0] i_stage,
  input logic             i_cfl_busy,

  // Release
  output logic    o_trk_frel_vld,
  output rw_trk_t o_trk_frel_trk,
  output logic    o_cfl_frel_vld,
  output rw_trk_t o_cfl_frel_trk,
  output logic    o_block,
  output logic    o_last_vld,
  output rw_trk_t o_last_trk,
  output logic    o_pend
);

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------

  // Lookup gives no holder, because it holds an event keyed on a holder
  // that is released in the same cycle
  function automatic logic named(rw_pe_tag_t [4:0] stage, rw_trk_t trk);
    named = 1'b0;
    for (int s = 0; s < 5; s++) begin
      if (stage[s].vld &&
          ((stage[s].trk_vld && (stage[s].trk == trk)) ||
           (stage[s].holder_vld && (stage[s].holder == trk)))) begin
        named = 1'b1;
      end
    end
  endfunction

  // The link release is taken into a register first, because the
  // transmitter reads it out of its queue late in the cycle
  logic    lrel_vld_r;
  rw_rel_t lrel_r;
  logic    lrel_load;
  logic    load_rdy;
  logic    load_wait;

  logic    ack_cand;
  logic    ack_busy;
  logic    ack_go;
  logic    tx_busy;
  logic    tx_go;
  logic    tx_first_r;
  logic    pick_tx;

  // The arming of the head CompAck's tracker is read into a register and
  // used one cycle later, while the same head waits and its tracker is not
  // written, because the wide read would otherwise reach select's
  // arbitration. Until then neither select nor the release takes the head.
  // A known head is the one of the previous cycle, because the source is a
  // queue whose head stays until it is popped. The release therefore takes
  // the head and its tracker from registers, and the response port reaches
  // neither its compares nor its choice.
  logic    fire;
  rw_trk_t fire_trk;
  logic    ack_head;
  logic    ack_armed_r;
  logic    ack_known_r;
  rw_trk_t ack_trk_r;

  assign ack_head = i_ack_vld && i_ack_trk_vld && (i_ack_code == EV_H_F_COMPACK);
  assign ack_cand = ack_known_r && ack_armed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_known_r <= 1'b0;
    end else begin
      ack_known_r <= ack_head && !i_ack_popped &&
                     !(i_st_vld && (i_st_trk == i_ack_trk)) &&
                     !(i_free_vld && (i_free_trk == i_ack_trk)) &&
                     !(fire && (fire_trk == i_ack_trk));
    end
  end

  always_ff @(posedge i_clk) begin
    ack_armed_r <= i_trk_frel[i_ack_trk] == FREL_ON_ACK;
    ack_trk_r   <= i_ack_trk;
  end

  // A kept tracker is not released, so its record waits for nothing in the
  // pipeline. Its tracker may already be free and given to another event.
  assign ack_busy = named(i_stage, ack_trk_r);
  assign tx_busy  = named(i_stage, lrel_r.trk) && !lrel_r.keep;

  // The busy flag of the conflict unit and the ready of the parked CompAck
  // come late in the cycle. Each release output is formed for both values
  // of the ready and without the flag, and the two select last.
  logic ack_ok;
  logic tx_ok;
  logic tx_turn;
  logic pick_rdy;
  logic pick_wait;
  logic pick_ok;
  logic fire_rdy;
  logic fire_wait;

  assign ack_ok = ack_cand && !ack_busy;
  assign ack_go = ack_ok && !i_cfl_busy;
  assign tx_ok  = lrel_vld_r && !tx_busy && (!lrel_r.park_vld || i_park_rdy);
  assign tx_go  = tx_ok && !i_cfl_busy;

  // A release waits while the conflict unit has list jobs queued, because
  // it may need the list port itself
  logic cfl_wait;

  assign cfl_wait  = (ack_cand || lrel_vld_r) && i_cfl_busy;

  // Alternate when both can go
  assign tx_turn   = lrel_vld_r && !tx_busy && (!ack_ok || tx_first_r);
  assign pick_rdy  = tx_turn;
  assign pick_wait = tx_turn && !lrel_r.park_vld;
  assign pick_ok   = i_park_rdy ? pick_rdy : pick_wait;
  assign pick_tx   = pick_ok && !i_cfl_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_first_r <= 1'b0;
    end else if (ack_go && tx_go) begin
      tx_first_r <= !pick_tx;
    end
  end

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------

  // The released tracker is chosen without the busy flag, which only holds
  // the valid low. It then names the tracker that would have gone, and the
  // head's tracker while no release is due.
  rw_trk_t ack_trk;
  rw_trk_t rdy_trk;
  rw_trk_t wait_trk;

  assign ack_trk        = ack_known_r ? ack_trk_r : i_ack_trk;
  assign rdy_trk        = tx_turn ? lrel_r.trk : ack_trk;
  assign wait_trk       = pick_wait ? lrel_r.trk : ack_trk;

  assign fire_rdy       = (pick_rdy || ack_ok) && !(pick_rdy && lrel_r.keep);
  assign fire_wait      = (pick_wait || ack_ok) && !(pick_wait && lrel_r.keep);
  assign fire           = !i_cfl_busy && (i_park_rdy ? fire_rdy : fire_wait);
  assign fire_trk       = i_park_rdy ? rdy_trk : wait_trk;

  assign o_ack_claim    = ack_known_r ? ack_armed_r : ack_head;
  assign o_ack_pop      = ack_ok && !pick_ok && !i_cfl_busy;
  assign o_lrel_pop     = lrel_load;

  assign o_park_vld     = i_park_rdy && !i_cfl_busy && pick_rdy && lrel_r.park_vld;
  assign o_park_node    = lrel_r.park_node;
  assign o_park_id      = lrel_r.park_id;

  assign o_trk_frel_vld = fire;
  assign o_trk_frel_trk = fire_trk;
  assign o_cfl_frel_vld = fire;
  assign o_cfl_frel_trk = fire_trk;

  // Select stops while a release waits on the pipeline
  assign o_block        = (ack_cand && ack_busy) || (lrel_vld_r && tx_busy) || cfl_wait;

  // Link release register
  assign o_pend         = lrel_vld_r;
  assign load_rdy       = i_lrel_vld && (i_cfl_busy ? !lrel_vld_r : (!lrel_vld_r || pick_rdy));
  assign load_wait      = i_lrel_vld && (i_cfl_busy ? !lrel_vld_r : (!lrel_vld_r || pick_wait));
  assign lrel_load      = i_park_rdy ? load_rdy : load_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lrel_vld_r <= 1'b0;
    end else if (lrel_load) begin
      lrel_vld_r <= 1'b1;
    end else if (pick_tx) begin
      lrel_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lrel_load) begin
      lrel_r <= i_lrel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_last_vld <= 1'b0;
    end else begin
      o_last_vld <= fire;
    end
  end

  always_ff @(posedge i_clk) begin
    o_last_trk <= fire_trk;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_ack_pop, pick_tx}));

  a_release_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> !named(i_stage, fire_trk));

  // The release reads the head from registers
  a_ack_head_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ack_known_r |-> ack_head && (i_ack_trk == ack_trk_r));

  a_park_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_park_vld |-> i_park_rdy);
`endif

endmodule

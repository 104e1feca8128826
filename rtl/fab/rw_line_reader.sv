// =============================================================================
// rw_line_reader.sv
// Data message queue reading lines from the data buffer
// =============================================================================

module rw_line_reader
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter int DEPTH  = 16,
  parameter int INFO_W = 32
) (
  input logic i_clk,
  input logic i_rst_n,

  // Message push
  input  logic                           i_push,
  input  rw_slot_t                       i_slot,
  input  logic                           i_free,
  input  logic     [         INFO_W-1:0] i_info,
  output logic     [$clog2(DEPTH+1)-1:0] o_count,
  input  logic                           i_hold_last,

  // Data buffer read
  output logic     o_dbr_vld,
  output rw_slot_t o_dbr_slot,
  output logic     o_dbr_free,
  input  logic     i_dbr_gnt,
  input  logic     i_dbr_dvld,
  input  logic     i_dbr_beat,
  input  rw_beat_t i_dbr_data,

  // Beats of the head message
  output logic                  o_vld,
  output logic                  o_beat,
  output rw_beat_t              o_data,
  output logic     [INFO_W-1:0] o_info,
  input  logic                  i_rdy
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int BEAT_Q = 4;
  localparam int BEAT_CNT_W = $clog2(BEAT_Q + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Message storage
  // ---------------------------------------------------------------------------

  // Three pointers walk the ring: push, read issue and send head. A message
  // leaves only after its second beat has been sent.
  logic     [ PTR_W-1:0] wr_ptr_r;
  logic     [ PTR_W-1:0] issue_ptr_r;
  logic     [ PTR_W-1:0] head_ptr_r;
  logic     [ CNT_W-1:0] count_r;
  logic     [ CNT_W-1:0] count_nxt;
  logic     [ CNT_W-1:0] unissued_r;
  logic     [ CNT_W-1:0] unissued_nxt;
  rw_slot_t              slot_r       [DEPTH];
  logic                  free_r       [DEPTH];
  logic     [INFO_W-1:0] info_r       [DEPTH];

  logic                  issue;
  logic                  take;
  logic                  done;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      slot_r[wr_ptr_r] <= i_slot;
      free_r[wr_ptr_r] <= i_free;
      info_r[wr_ptr_r] <= i_info;
    end
  end

  always_comb begin
    count_nxt    = count_r;
    unissued_nxt = unissued_r;
    case ({
      i_push, done
    })
      2'b10:   count_nxt = count_r + 1'b1;
      2'b01:   count_nxt = count_r - 1'b1;
      default: count_nxt = count_r;
    endcase
    case ({
      i_push, issue
    })
      2'b10:   unissued_nxt = unissued_r + 1'b1;
      2'b01:   unissued_nxt = unissued_r - 1'b1;
      default: unissued_nxt = unissued_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      issue_ptr_r <= '0;
      head_ptr_r  <= '0;
      count_r     <= '0;
      unissued_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      if (issue) begin
        issue_ptr_r <= (issue_ptr_r == LAST) ? '0 : issue_ptr_r + 1'b1;
      end
      if (done) begin
        head_ptr_r <= (head_ptr_r == LAST) ? '0 : head_ptr_r + 1'b1;
      end
      count_r    <= count_nxt;
      unissued_r <= unissued_nxt;
    end
  end

  assign o_count = count_r;
  assign o_info  = info_r[head_ptr_r];

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  // A line is requested only when the beat buffer can take both of its beats,
  // because the data buffer returns them without a ready.
  logic     [BEAT_CNT_W-1:0] flight_r;
  logic     [BEAT_CNT_W-1:0] flight_nxt;
  logic     [BEAT_CNT_W-1:0] buf_count;
  logic                      room;

  // An error completion names no slot (all ones) and is sent as two zero
  // beats without a read. Its beats take the return cycles of a read issued in its place,
  // so no read is issued in the following cycle and none may be in flight.
  logic                      blank;
  logic                      blank_go;
  logic     [           1:0] blank_r;
  logic                      dvld;
  logic                      dbeat;
  rw_beat_t                  ddata;

  // Read issue bypass
  // A message pushed while nothing is waiting to issue is read in its push
  // cycle, straight from the inputs, which saves a cycle on an idle channel.
  logic                      next_vld;
  rw_slot_t                  next_slot;
  logic                      next_free;

  assign next_vld   = (unissued_r != '0) || i_push;
  assign next_slot  = (unissued_r != '0) ? slot_r[issue_ptr_r] : i_slot;
  assign next_free  = (unissued_r != '0) ? free_r[issue_ptr_r] : i_free;

  assign blank      = next_vld && (next_slot == '1);
  assign room       = (int'(buf_count) + int'(flight_r)) <= (BEAT_Q - 2);
  assign blank_go   = blank && room && (flight_r == '0) && !blank_r[0];
  assign o_dbr_vld  = next_vld && room && !blank && !blank_r[0];
  assign o_dbr_slot = next_slot;
  assign o_dbr_free = next_free;
  assign issue      = (o_dbr_vld && i_dbr_gnt) || blank_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_r <= '0;
    end else begin
      blank_r <= {blank_r[0], blank_go};
    end
  end

  assign dvld  = i_dbr_dvld || (|blank_r);
  assign dbeat = i_dbr_dvld ? i_dbr_beat : blank_r[1];
  assign ddata = i_dbr_dvld ? i_dbr_data : '0;

  always_comb begin
    flight_nxt = flight_r;
    if (issue) begin
      flight_nxt = flight_nxt + BEAT_CNT_W'(2);
    end
    if (dvld) begin
      flight_nxt = flight_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= flight_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat buffer
  // ---------------------------------------------------------------------------

  // A returned beat goes straight to the output when the buffer is empty,
  // which keeps the read to one cycle on an idle channel.
  logic            buf_vld;
  logic [BEAT_W:0] buf_head;
  logic            buf_push;
  logic            buf_pop;
  logic            hold_head;

  rw_port_fifo #(
    .DEPTH(BEAT_Q),
    .WIDTH(BEAT_W + 1)
  ) u_beat_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (buf_push),
    .i_data ({dbeat, ddata}),
    .i_pop  (buf_pop),
    .o_vld  (buf_vld),
    .o_data (buf_head),
    .o_count(buf_count)
  );

  assign hold_head = i_hold_last && (count_r == CNT_W'(1));
  assign o_vld     = (buf_vld || dvld) && !hold_head;
  assign o_beat    = buf_vld ? buf_head[BEAT_W] : dbeat;
  assign o_data    = buf_vld ? buf_head[BEAT_W-1:0] : ddata;
  assign take      = o_vld && i_rdy;
  assign buf_pop   = take && buf_vld;
  assign buf_push  = dvld && !(take && !buf_vld);
  assign done      = take && o_beat;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  rw_slot_t dbr_slot_q;

  always_ff @(posedge i_clk) begin
    dbr_slot_q <= o_dbr_slot;
  end

  logic expect_beat_r;
  logic read_wait;

  assign read_wait = o_dbr_vld && !i_dbr_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_beat_r <= 1'b0;
    end else if (dvld) begin
      expect_beat_r <= ~dbeat;
    end
  end

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(count_r) < DEPTH));

  a_dvld_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dvld |-> (flight_r != '0));

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dvld |-> (dbeat == expect_beat_r));

  a_blank_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_dbr_dvld && (|blank_r)));

  a_read_stable :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    read_wait |=> o_dbr_vld && (o_dbr_slot == dbr_slot_q)
  );

  a_beats_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_vld |-> (count_r != '0));

  a_unissued_le_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unissued_r <= count_r);
`endif

endmodule

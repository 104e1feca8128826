// =============================================================================
// rw_fab_tx_data.sv
// Fabric data transmit, line reads on credit
// =============================================================================

module rw_fab_tx_data
  import rw_cfg_pkg::*;
  import rw_pkg::*;
#(
  parameter int INFO_W = 32,
  parameter int CRD_W  = 8
) (
  input logic i_clk,
  input logic i_rst_n,

  // Engine output queue
  input  logic                  i_push,
  input  rw_slot_t              i_slot,
  input  logic                  i_free,
  input  logic     [INFO_W-1:0] i_info,
  output logic                  o_afull,

  // Data buffer read
  output logic     o_dbr_vld,
  output rw_slot_t o_dbr_slot,
  output logic     o_dbr_free,
  input  logic     i_dbr_gnt,
  input  logic     i_dbr_dvld,
  input  logic     i_dbr_beat,
  input  rw_beat_t i_dbr_data,

  // Fabric port
  output logic                  o_vld,
  output logic     [INFO_W-1:0] o_info,
  output logic                  o_beat,
  output rw_beat_t              o_data,
  input  logic                  i_crd
);

  localparam int DEPTH = OUT_DAT_Q;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Message queue
  // ---------------------------------------------------------------------------

  // Push, read issue and send pointers walk one ring. A message leaves when
  // its beat 1 is sent.
  logic     [ PTR_W-1:0] wr_ptr_r;
  logic     [ PTR_W-1:0] issue_ptr_r;
  logic     [ PTR_W-1:0] send_ptr_r;
  logic     [ CNT_W-1:0] count_r;
  logic     [ CNT_W-1:0] count_nxt;
  logic     [ CNT_W-1:0] unissued_r;
  logic     [ CNT_W-1:0] unissued_nxt;
  rw_slot_t              slot_r         [DEPTH];
  logic                  free_r         [DEPTH];
  logic     [INFO_W-1:0] info_r         [DEPTH];
  logic                  afull_r;

  logic                  issue;
  logic                  done;

  // Next values by grant outcome
  (* keep *)
  logic     [ CNT_W-1:0] unissued_gnt;
  (* keep *)
  logic     [ CNT_W-1:0] unissued_wait;
  (* keep *)
  logic     [ PTR_W-1:0] issue_ptr_gnt;
  (* keep *)
  logic     [ PTR_W-1:0] issue_ptr_wait;

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      slot_r[wr_ptr_r] <= i_slot;
      free_r[wr_ptr_r] <= i_free;
      info_r[wr_ptr_r] <= i_info;
    end
  end

  always_comb begin
    case ({
      i_push, done
    })
      2'b10:   count_nxt = count_r + 1'b1;
      2'b01:   count_nxt = count_r - 1'b1;
      default: count_nxt = count_r;
    endcase
    unissued_nxt = i_dbr_gnt ? unissued_gnt : unissued_wait;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r    <= '0;
      issue_ptr_r <= '0;
      send_ptr_r  <= '0;
      count_r     <= '0;
      unissued_r  <= '0;
      afull_r     <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
      end
      issue_ptr_r <= i_dbr_gnt ? issue_ptr_gnt : issue_ptr_wait;
      if (done) begin
        send_ptr_r <= (send_ptr_r == LAST) ? '0 : send_ptr_r + 1'b1;
      end
      count_r    <= count_nxt;
      unissued_r <= unissued_nxt;
      afull_r    <= (DEPTH - int'(count_nxt)) < OUT_Q_AFULL;
    end
  end

  assign o_afull = afull_r;

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------

  // Both beat credits are taken when the line is read, because the data
  // buffer returns the beats without a ready
  logic [CRD_W-1:0] crd_r;
  logic [CRD_W-1:0] crd_nxt;
  logic             crd_two;
  (* keep *)
  logic [CRD_W-1:0] crd_gnt;
  (* keep *)
  logic [CRD_W-1:0] crd_wait;

  assign crd_two = (crd_r >= CRD_W'(2));
  assign crd_nxt = i_dbr_gnt ? crd_gnt : crd_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crd_r <= '0;
    end else begin
      crd_r <= crd_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  // A message pushed while nothing waits to issue is read in its push cycle.
  // The data buffer returns the beats of a line in order, at most one a
  // cycle, and each goes straight into the output register.
  logic           next_vld;
  rw_slot_t       next_slot;
  logic           next_free;
  logic           blank;
  logic           blank_go;
  logic           issued_r;
  logic           read_go;
  logic     [1:0] flight_r;
  logic           blank_b0_r;
  logic           blank_b1_r;

  assign next_vld   = (unissued_r != '0) || i_push;
  assign next_slot  = (unissued_r != '0) ? slot_r[issue_ptr_r] : i_slot;
  assign next_free  = (unissued_r != '0) ? free_r[issue_ptr_r] : i_free;

  // An error completion names no slot and is sent as two zero beats. It
  // waits until no read beat is outstanding, and no read follows it in the
  // next cycle, so its beats never meet those of a read.
  assign blank      = (next_slot == '1);
  assign o_dbr_vld  = next_vld && !blank && crd_two && !issued_r;
  assign o_dbr_slot = next_slot;
  assign o_dbr_free = next_free;
  assign read_go    = o_dbr_vld && i_dbr_gnt;
  assign blank_go   = next_vld && blank && crd_two && !issued_r && (flight_r == '0);
  assign issue      = read_go || blank_go;

  // ---------------------------------------------------------------------------
  // Next values for both grant outcomes
  // ---------------------------------------------------------------------------

  // The grant returns from the data buffer late in the cycle, so each
  // register behind it takes its next value for either outcome, kept apart
  // in synthesis, and the grant picks one last. An error completion issues
  // without a grant.
  logic             issue_on_gnt;
  logic [CNT_W-1:0] unissued_taken;
  logic [CNT_W-1:0] unissued_kept;
  logic [PTR_W-1:0] issue_ptr_inc;
  logic [CRD_W-1:0] crd_kept;
  logic [CRD_W-1:0] crd_taken;

  assign issue_on_gnt   = o_dbr_vld || blank_go;
  assign unissued_taken = i_push ? unissued_r : unissued_r - 1'b1;
  assign unissued_kept  = i_push ? unissued_r + 1'b1 : unissued_r;
  assign issue_ptr_inc  = (issue_ptr_r == LAST) ? '0 : issue_ptr_r + 1'b1;
  assign crd_kept       = crd_r + CRD_W'(i_crd);
  assign crd_taken      = crd_kept - CRD_W'(2);

  assign unissued_gnt   = issue_on_gnt ? unissued_taken : unissued_kept;
  assign unissued_wait  = blank_go ? unissued_taken : unissued_kept;
  assign issue_ptr_gnt  = issue_on_gnt ? issue_ptr_inc : issue_ptr_r;
  assign issue_ptr_wait = blank_go ? issue_ptr_inc : issue_ptr_r;
  assign crd_gnt        = issue_on_gnt ? crd_taken : crd_kept;
  assign crd_wait       = blank_go ? crd_taken : crd_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r   <= 1'b0;
      flight_r   <= '0;
      blank_b0_r <= 1'b0;
      blank_b1_r <= 1'b0;
    end else begin
      issued_r   <= issue;
      flight_r   <= flight_r + (read_go ? 2'd2 : 2'd0) - 2'(i_dbr_dvld);
      blank_b0_r <= blank_go;
      blank_b1_r <= blank_b0_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  logic                  beat_vld;
  logic                  beat_num;
  logic                  out_vld_r;
  logic                  out_beat_r;
  rw_beat_t              out_data_r;
  logic     [INFO_W-1:0] out_info_r;

  assign beat_vld = i_dbr_dvld || blank_b0_r || blank_b1_r;
  assign beat_num = i_dbr_dvld ? i_dbr_beat : blank_b1_r;
  assign done     = beat_vld && beat_num;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_vld_r <= 1'b0;
    end else begin
      out_vld_r <= beat_vld;
    end
  end

  // Loaded every cycle, because only a valid beat is looked at
  always_ff @(posedge i_clk) begin
    out_beat_r <= beat_num;
    out_data_r <= i_dbr_dvld ? i_dbr_data : '0;
    out_info_r <= info_r[send_ptr_r];
  end

  // Gated by reset, so that nothing is sent in the first reset cycle
  assign o_vld  = out_vld_r && i_rst_n;
  assign o_beat = out_beat_r;
  assign o_data = out_data_r;
  assign o_info = out_info_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic expect_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_beat_r <= 1'b0;
    end else if (beat_vld) begin
      expect_beat_r <= ~beat_num;
    end
  end

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(count_r) < DEPTH));

  a_beat_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_vld |-> (beat_num == expect_beat_r));

  a_flight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight_r != 2'd3);

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dbr_dvld |-> (flight_r != '0));

  a_beat_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_dbr_dvld && (blank_b0_r || blank_b1_r)));

  a_beat_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_vld |-> (count_r != unissued_r));

  logic     read_wait;
  rw_slot_t dbr_slot_q;

  always_ff @(posedge i_clk) begin
    dbr_slot_q <= o_dbr_slot;
  end

  assign read_wait = o_dbr_vld && !i_dbr_gnt;

  a_read_stable :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    read_wait |=> o_dbr_vld && (o_dbr_slot == dbr_slot_q)
  );

  a_crd_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crd |-> (crd_r != '1));

  a_unissued_le_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unissued_r <= count_r);
`endif

endmodule

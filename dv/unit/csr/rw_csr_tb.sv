// =============================================================================
// rw_csr_tb.sv
// Unit testbench of the APB register block
// =============================================================================

module rw_csr_tb
  import rw_cfg_pkg::*;
  import rw_pkg::*;
;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int RESET_CYCLES = 3;
  localparam int READY_LIMIT = 8;
  localparam int DEPTH = 1024;

  // Offsets and values from the register map
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_QSC = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_TO_EPOCH = 12'h020;
  localparam logic [11:0] A_TO_LIMIT = 12'h024;
  localparam logic [11:0] A_TBL_ADDR = 12'h040;
  localparam logic [11:0] A_TBL_DATA_LO = 12'h044;
  localparam logic [11:0] A_TBL_DATA_HI = 12'h048;
  localparam logic [11:0] A_TBL_STAT = 12'h04C;
  localparam logic [11:0] A_ERR_STAT = 12'h060;
  localparam logic [11:0] A_ERR_IRQ_EN = 12'h064;
  localparam logic [11:0] A_ERR_INFO = 12'h068;
  localparam logic [11:0] A_ERR_CNT = 12'h074;
  localparam logic [11:0] A_HOLE = 12'h018;
  localparam logic [11:0] A_UNALIGNED = 12'h022;

  localparam logic [31:0] V_ID = 32'h5243_4342;
  localparam logic [31:0] V_VERSION = 32'h0001_0100;
  localparam logic [31:0] V_TO_EPOCH = 32'h0000_1000;
  localparam logic [31:0] V_TO_LIMIT = 32'h0000_020F;
  localparam logic [31:0] V_CTRL_RUN = 32'h0000_0003;
  localparam logic [31:0] V_CTRL_ABSENT = 32'h0000_0004;
  localparam logic [31:0] V_CTRL_NODE = 32'h0000_2A00;
  localparam logic [31:0] V_STATUS_LNK_UP = 32'h0000_0010;

  // STATUS with every tracker idle and the link up, with the engine stopped
  // (window open) and running (window closed)
  localparam logic [31:0] V_STATUS_STOPPED = 32'h0000_0097;
  localparam logic [31:0] V_STATUS_RUNNING = 32'h0000_0057;

  // Register fields of the table load check
  localparam int TBL_STAT_INDEX_LSB = 16;
  localparam int ERR_INFO_TIDX_LSB = 8;
  localparam logic [31:0] V_ERR_STAT_TBL = 32'h0000_0108;
  localparam logic [31:0] V_ERR_TYPE_TBL = 32'h0000_0004;
  localparam logic [31:0] V_IRQ_EN_TBL = 32'h0000_0008;
  localparam logic [31:0] V_QSC_STEP3 = 32'h0000_0003;
  localparam int QSC_SETTLE = 8;

  // Entry bits that the load rule reads
  localparam int E_VLD = 63;
  localparam int E_T_ALLOC = 21;
  localparam int E_T_FREE = 20;
  localparam int E_T_WAIT = 19;
  localparam int E_T_PARK = 18;
  localparam int E_T_HOLD = 17;
  localparam int E_SAVE = 10;
  localparam int E_MSG0 = 41;
  localparam int E_MSG1 = 27;
  localparam int E_SF_OP = 23;
  localparam int E_FREL = 13;
  localparam int E_RSVD = 0;

  // ---------------------------------------------------------------------------
  // Clock, reset and ports
  // ---------------------------------------------------------------------------

  logic                  clk;
  logic                  rst_n;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic     [      11:0] paddr;
  logic     [      31:0] pwdata;
  logic     [      31:0] prdata;
  logic                  pready;
  logic                  pslverr;

  logic                  tbl_we;
  logic     [TIDX_W-1:0] tbl_waddr;
  logic     [ TBL_W-1:0] tbl_wdata;
  logic                  tbl_re;
  logic     [TIDX_W-1:0] tbl_raddr;
  logic     [ TBL_W-1:0] tbl_rdata;

  logic                  irq;
  logic                  en;
  logic                  lnk_up;
  logic                  peer_absent;

  // Configuration and peer-loss outputs are not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  rw_node_t              node_id;
  logic     [       1:0] qsc_step;
  logic     [      15:0] to_epoch;
  logic     [       3:0] to_limit;
  logic     [       3:0] esc_limit;
  logic                  peer_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rw_csr u_csr (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_psel         (psel),
    .i_penable      (penable),
    .i_pwrite       (pwrite),
    .i_paddr        (paddr),
    .i_pwdata       (pwdata),
    .o_prdata       (prdata),
    .o_pready       (pready),
    .o_pslverr      (pslverr),
    .o_irq          (irq),
    .o_node_id      (node_id),
    .o_en           (en),
    .o_peer_absent  (peer_absent),
    .o_qsc_step     (qsc_step),
    .o_to_epoch     (to_epoch),
    .o_to_limit     (to_limit),
    .o_esc_limit    (esc_limit),
    .o_tbl_we       (tbl_we),
    .o_tbl_waddr    (tbl_waddr),
    .o_tbl_wdata    (tbl_wdata),
    .o_tbl_re       (tbl_re),
    .o_tbl_raddr    (tbl_raddr),
    .i_tbl_rdata    (tbl_rdata),
    .i_busy         (1'b0),
    .i_otrk_idle    (1'b1),
    .i_itrk_req_idle(1'b1),
    .i_itrk_idle    (1'b1),
    .i_sf_init_busy (1'b0),
    .i_slot_used    ('0),
    .i_err_vld      (1'b0),
    .i_err_code     ('0),
    .i_err_tidx     ('0),
    .i_err_trk      ('0),
    .i_err_addr     ('0),
    .i_to_vld       (1'b0),
    .i_to_trk       ('0),
    .i_lnk_up       (lnk_up),
    .o_peer_lost    (peer_lost)
  );

  // Table RAM stand-in, one cycle read. Like the macro it has no reset and
  // keeps its contents through a reset of the block.
  logic [TBL_W-1:0] ram[DEPTH];

  always_ff @(posedge clk) begin
    if (tbl_we) begin
      ram[tbl_waddr] <= tbl_wdata;
    end
    if (tbl_re) begin
      tbl_rdata <= ram[tbl_raddr];
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  string test_name;
  int    seed;
  int    errors;
  int    cycle;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what, string expected, string seen);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s seed=%0d cycle=%0d %s: expected %s, seen %s", test_name, seed, cycle, what,
               expected, seen);
    end
  endfunction

  // Table port reads. Every test checks that the RAM is read at the end of
  // the setup cycle of each TBL_DATA_LO read and at no other edge, because a
  // window read takes the engine's table port. An access already in its
  // access phase in the first cycle after reset is decoded in that cycle.
  logic rst_seen;
  logic lo_setup;
  int   tbl_reads;

  assign lo_setup = psel && !pwrite && (paddr == A_TBL_DATA_LO) && (!penable || !rst_seen);

  always @(posedge clk) begin
    if (rst_n && (tbl_re !== lo_setup)) begin
      fail($sformatf("table read enable, PSEL %b PENABLE %b PWRITE %b PADDR %h", psel, penable,
                     pwrite, paddr), $sformatf("%b", lo_setup), $sformatf("%b", tbl_re));
    end
    if (rst_n && tbl_re) begin
      tbl_reads <= tbl_reads + 1;
    end
    rst_seen <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  // Inputs change after the falling edge and outputs are sampled one time
  // unit before the rising edge
  task automatic bus_idle();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit err, output int waits);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #4;
      if (pready) begin
        break;
      end
      if (++waits > READY_LIMIT) begin
        fail($sformatf("PREADY for %h", addr), "within the limit", "none");
        break;
      end
      @(negedge clk);
    end
    rdata = prdata;
    err   = pslverr;
  endtask

  // A register access with its expected wait states and PSLVERR
  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value, input int waits,
                             input bit err);
    logic [31:0] rdata;
    bit          seen_err;
    int          seen_waits;
    transfer(1'b0, addr, '0, rdata, seen_err, seen_waits);
    if (rdata !== value)
      fail($sformatf("read data of %h", addr), $sformatf("%h", value), $sformatf("%h", rdata));
    if (seen_waits != waits)
      fail($sformatf("wait states of the read of %h", addr), $sformatf("%0d", waits), $sformatf(
           "%0d", seen_waits));
    if (seen_err !== err)
      fail($sformatf("PSLVERR of the read of %h", addr), $sformatf("%0d", err), $sformatf(
           "%0d", seen_err));
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] value, input bit err);
    logic [31:0] rdata;
    bit          seen_err;
    int          seen_waits;
    transfer(1'b1, addr, value, rdata, seen_err, seen_waits);
    if (seen_waits != 0)
      fail($sformatf("wait states of the write of %h", addr), "0", $sformatf("%0d", seen_waits));
    if (seen_err !== err)
      fail($sformatf("PSLVERR of the write of %h", addr), $sformatf("%0d", err), $sformatf(
           "%0d", seen_err));
    if (err && rdata !== '0)
      fail($sformatf("read data of the refused write of %h", addr), "0", $sformatf("%h", rdata));
  endtask

  task automatic write_entry(input int index, input logic [63:0] value);
    expect_write(A_TBL_ADDR, 32'(index), 1'b0);
    expect_write(A_TBL_DATA_LO, value[31:0], 1'b0);
    expect_write(A_TBL_DATA_HI, value[63:32], 1'b0);
  endtask

  task automatic expect_entry(input int index, input logic [63:0] value);
    expect_write(A_TBL_ADDR, 32'(index), 1'b0);
    expect_read(A_TBL_DATA_LO, value[31:0], 1, 1'b0);
    expect_read(A_TBL_DATA_HI, value[63:32], 0, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Reset values, wait states, PSLVERR and the zero read data of a refused
  // access
  task automatic test_access();
    expect_read(A_ID, V_ID, 0, 1'b0);
    expect_read(A_VERSION, V_VERSION, 0, 1'b0);
    expect_read(A_TO_EPOCH, V_TO_EPOCH, 0, 1'b0);
    expect_read(A_TO_LIMIT, V_TO_LIMIT, 0, 1'b0);
    expect_read(A_CTRL, 32'h0, 0, 1'b0);
    expect_read(A_HOLE, 32'h0, 0, 1'b1);
    expect_read(A_UNALIGNED, 32'h0, 0, 1'b1);
    expect_write(A_ID, 32'hFFFF_FFFF, 1'b1);
    expect_read(A_ID, V_ID, 0, 1'b0);
    expect_write(A_HOLE, 32'h1234_5678, 1'b1);
    expect_write(A_UNALIGNED, 32'h0000_0055, 1'b1);
    expect_read(A_TO_EPOCH, V_TO_EPOCH, 0, 1'b0);
    expect_write(A_TO_EPOCH, 32'hFFFF_0123, 1'b0);
    expect_read(A_TO_EPOCH, 32'h0000_0123, 0, 1'b0);
    expect_write(A_TO_LIMIT, 32'hFFFF_F5F3, 1'b0);
    expect_read(A_TO_LIMIT, 32'h0000_0503, 0, 1'b0);
    bus_idle();
  endtask

  // Window writes and reads of rows that the load rule accepts, index
  // increment and wrap, the closed window, and the table reads of the window
  task automatic test_window();
    logic [63:0] value[4];
    for (int i = 0; i < 4; i++) begin
      value[i] = plain_row();
    end
    expect_read(A_STATUS, V_STATUS_STOPPED, 0, 1'b0);
    expect_write(A_TBL_ADDR, 32'd1022, 1'b0);
    for (int i = 0; i < 4; i++) begin
      expect_write(A_TBL_DATA_LO, value[i][31:0], 1'b0);
      expect_write(A_TBL_DATA_HI, value[i][63:32], 1'b0);
    end
    expect_read(A_TBL_ADDR, 32'd2, 0, 1'b0);
    expect_write(A_TBL_ADDR, 32'd1022, 1'b0);
    for (int i = 0; i < 4; i++) begin
      expect_read(A_TBL_DATA_LO, value[i][31:0], 1, 1'b0);
      expect_read(A_TBL_DATA_HI, value[i][63:32], 0, 1'b0);
    end
    expect_read(A_TBL_ADDR, 32'd2, 0, 1'b0);

    // Closed window: the high write is refused and the index stays
    expect_write(A_CTRL, V_CTRL_RUN, 1'b0);
    expect_read(A_STATUS, V_STATUS_RUNNING, 0, 1'b0);
    expect_write(A_TBL_ADDR, 32'd1023, 1'b0);
    expect_write(A_TBL_DATA_LO, ~value[1][31:0], 1'b0);
    expect_write(A_TBL_DATA_HI, ~value[1][63:32], 1'b1);
    expect_read(A_TBL_ADDR, 32'd1023, 0, 1'b0);
    expect_read(A_TBL_DATA_LO, value[1][31:0], 1, 1'b0);
    expect_read(A_TBL_DATA_HI, value[1][63:32], 0, 1'b0);
    expect_read(A_TBL_ADDR, 32'd0, 0, 1'b0);
    bus_idle();
    window_reads(value[2], value[3]);
  endtask

  task automatic expect_table_reads(input string what, input int start_reads, input int count);
    int seen;
    seen = tbl_reads - start_reads;
    if (seen != count)
      fail({"table reads of ", what}, $sformatf("%0d", count), $sformatf("%0d", seen));
  endtask

  // One table read for each read of TBL_DATA_LO, back to back or not, and
  // none for its write, for the offsets one address bit away from it, or
  // while PSEL is low
  task automatic window_reads(input logic [63:0] first, input logic [63:0] second);
    logic [11:0] near;
    logic [31:0] rdata;
    bit          mapped;
    bit          err;
    int          waits;
    int          start_reads;

    expect_write(A_TBL_ADDR, 32'd0, 1'b0);
    start_reads = tbl_reads;
    expect_read(A_TBL_DATA_LO, first[31:0], 1, 1'b0);
    expect_read(A_TBL_DATA_LO, first[31:0], 1, 1'b0);
    expect_table_reads("two reads back to back", start_reads, 2);
    start_reads = tbl_reads;
    expect_read(A_TBL_DATA_HI, first[63:32], 0, 1'b0);
    expect_write(A_TBL_DATA_LO, ~second[31:0], 1'b0);
    expect_table_reads("TBL_DATA_HI and a TBL_DATA_LO write", start_reads, 0);

    // PSEL low with the address and direction of a table read
    start_reads = tbl_reads;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = A_TBL_DATA_LO;
    repeat (4) @(negedge clk);
    expect_table_reads("idle cycles", start_reads, 0);
    expect_read(A_TBL_DATA_LO, second[31:0], 1, 1'b0);
    expect_read(A_TBL_DATA_HI, second[63:32], 0, 1'b0);
    expect_table_reads("a read after idle cycles", start_reads, 1);

    // Neighbours, read and, where the write is refused, written
    for (int bit_index = 0; bit_index < 12; bit_index++) begin
      near        = A_TBL_DATA_LO ^ (12'h1 << bit_index);
      mapped      = near inside {A_VERSION, A_TBL_ADDR, A_TBL_STAT, A_ERR_IRQ_EN};
      start_reads = tbl_reads;
      transfer(1'b0, near, '0, rdata, err, waits);
      if (err !== !mapped)
        fail($sformatf("PSLVERR of the read of %h", near), $sformatf("%0d", !mapped), $sformatf(
             "%0d", err));
      if (waits != 0)
        fail($sformatf("wait states of the read of %h", near), "0", $sformatf("%0d", waits));
      if (err && rdata !== '0)
        fail($sformatf("read data of the refused read of %h", near), "0", $sformatf("%h", rdata));
      if (!mapped) begin
        expect_write(near, 32'hFFFF_FFFF, 1'b1);
      end
      expect_table_reads($sformatf("offset %h", near), start_reads, 0);
    end
    expect_entry(0, first);
    bus_idle();
  endtask

  // A reset in the access cycle of a table write ends the write without
  // effect, and an access already in its access phase when reset ends has
  // one wait state
  task automatic test_reset_access();
    logic [63:0] old_entry;
    logic [63:0] new_entry;
    // Both rows pass the load rule, so only reset can keep the new one out
    old_entry = plain_row();
    new_entry = plain_row();
    while (new_entry == old_entry) begin
      new_entry = plain_row();
    end
    write_entry(37, old_entry);
    expect_write(A_TBL_ADDR, 32'd37, 1'b0);
    expect_write(A_TBL_DATA_LO, new_entry[31:0], 1'b0);

    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_TBL_DATA_HI;
    pwdata  = new_entry[63:32];
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    #4;
    if (pready !== 1'b0) fail("PREADY in a reset cycle", "0", $sformatf("%b", pready));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    repeat (RESET_CYCLES) begin
      #4;
      if (pready !== 1'b0) fail("PREADY in a reset cycle", "0", $sformatf("%b", pready));
      @(negedge clk);
    end

    // Read of ID whose setup cycle is the last reset cycle
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = A_ID;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #4;
    if (pready !== 1'b0)
      fail("PREADY in the first cycle after reset", "0", $sformatf("%b", pready));
    @(negedge clk);
    #4;
    if (pready !== 1'b1 || prdata !== V_ID) begin
      fail("read of ID in the second cycle after reset", $sformatf("ready, %h", V_ID),
           $sformatf("ready %b, %h", pready, prdata));
    end
    expect_entry(37, old_entry);
    bus_idle();
  endtask

  // A random row that no kind of the load rule refuses, and that stays
  // clear of every kind when one message is added: no message, no SF_ALLOC
  // or undefined filter code, no fast release, zero reserved bits and no tracker action but alloc
  function automatic logic [63:0] plain_row();
    logic [63:0] row;
    row               = {$urandom(), $urandom()};
    row[E_MSG0+10+:4] = OQ_NONE;
    row[E_MSG1+10+:4] = OQ_NONE;
    row[E_FREL+:2]    = FREL_NONE;
    row[E_RSVD+:6]    = '0;
    row[E_T_WAIT]     = 1'b0;
    row[E_T_PARK]     = 1'b0;
    row[E_T_HOLD]     = 1'b0;
    if ((row[E_SF_OP+:4] == SF_ALLOC) || (row[E_SF_OP+:4] > SF_SET_TRK)) begin
      row[E_SF_OP+:4] = SF_NONE;
    end
    return row;
  endfunction

  function automatic logic [13:0] tmsg(rw_oq_e dst, rw_op_e op, logic [1:0] var_);
    return {dst, op, 3'($urandom()), var_};
  endfunction

  // A row that writes the holder's state under t_hold and keeps its own
  // tracker with one action
  function automatic logic [63:0] refused_row();
    logic [63:0] row;
    int          keep;
    row            = plain_row();
    keep           = $urandom_range(0, 2);
    row[E_VLD]     = 1'b1;
    row[E_T_HOLD]  = 1'b1;
    row[E_SAVE]    = 1'b1;
    row[E_T_FREE]  = 1'b0;
    row[E_T_ALLOC] = (keep == 0);
    row[E_T_WAIT]  = (keep == 1);
    row[E_T_PARK]  = (keep == 2);
    return row;
  endfunction

  // Rows of each kind of the load rule but the two tracker entry writes
  // (microarchitecture specification, section 4.5). Each pair is a refused
  // row and the same row just outside the kind, which is written.
  localparam int N_KINDS = 17;

  task automatic refused_kinds(input int index, input logic [63:0] last);
    logic [63:0] bad;
    logic [63:0] good;
    logic [63:0] held;
    held = last;
    for (int kind = 0; kind < N_KINDS; kind++) begin
      bad        = plain_row();
      bad[E_VLD] = 1'b1;
      good       = bad;
      case (kind)
        0: begin
          // Reserved bit set, against an invalid row
          bad[E_RSVD+$urandom_range(0, 5)] = 1'b1;
          good                             = bad;
          good[E_VLD]                      = 1'b0;
        end
        1: begin
          // Queue that does not exist
          bad[E_MSG0+:14]  = tmsg(rw_oq_e'(4'($urandom_range(9, 15))), OP_COMP_DATA, 2'd0);
          good[E_MSG0+:14] = tmsg(OQ_LNK_DAT, OP_COMP_DATA, 2'd0);
        end
        2: begin
          // Variant the queue does not define
          bad[E_MSG1+:14]  = tmsg(OQ_FAB_SNP, OP_SNP_SHARED, 2'($urandom_range(2, 3)));
          good[E_MSG1+:14] = tmsg(OQ_FAB_SNP, OP_SNP_SHARED, 2'd1);
        end
        3: begin
          bad[E_MSG0+:14]  = tmsg(OQ_LNK_SNP, OP_SNP_UNIQUE, 2'd1);
          good[E_MSG0+:14] = tmsg(OQ_LNK_SNP, OP_SNP_UNIQUE, 2'd0);
        end
        4: begin
          bad[E_MSG1+:14]  = tmsg(OQ_LNK_DAT, OP_SNP_RSP_DATA, 2'd3);
          good[E_MSG1+:14] = tmsg(OQ_LNK_DAT, OP_SNP_RSP_DATA, 2'd2);
        end
        5: begin
          bad[E_MSG0+:14]  = tmsg(OQ_LNK_REQ, OP_EVICT, 2'd2);
          good[E_MSG0+:14] = tmsg(OQ_LNK_REQ, OP_EVICT, 2'd1);
        end
        6: begin
          // Opcode the queue does not carry
          bad[E_MSG0+:14]  = tmsg(OQ_FAB_REQ, OP_EVICT, 2'd0);
          good[E_MSG0+:14] = tmsg(OQ_LNK_REQ, OP_EVICT, 2'd0);
        end
        7: begin
          bad[E_MSG1+:14]  = tmsg(OQ_FAB_RSP, OP_OWNED_LOCAL, 2'd0);
          good[E_MSG1+:14] = tmsg(OQ_LNK_RSP, OP_OWNED_LOCAL, 2'd0);
        end
        8: begin
          bad[E_MSG0+:14]  = tmsg(OQ_FAB_DAT, OP_NOP, 2'd0);
          good[E_MSG0+:14] = tmsg(OQ_NONE, OP_COMP_DATA, 2'd0);
        end
        9: begin
          // Two messages on one queue
          bad[E_MSG0+:14]  = tmsg(OQ_FAB_RSP, OP_COMP, 2'd0);
          bad[E_MSG1+:14]  = tmsg(OQ_FAB_RSP, OP_COMP_ACK, 2'd2);
          good[E_MSG0+:14] = tmsg(OQ_FAB_DAT, OP_COMP_DATA, 2'd0);
          good[E_MSG1+:14] = bad[E_MSG1+:14];
        end
        10: begin
          // SF_ALLOC beside a link snoop, which its victim needs
          bad[E_SF_OP+:4]  = SF_ALLOC;
          bad[E_MSG1+:14]  = tmsg(OQ_LNK_SNP, OP_SNP_SHARED, 2'd0);
          good[E_SF_OP+:4] = SF_SET_S;
          good[E_MSG1+:14] = bad[E_MSG1+:14];
        end
        11: begin
          // Fast release code 3
          bad[E_T_FREE]   = 1'b0;
          bad[E_FREL+:2]  = 2'd3;
          good            = bad;
          good[E_FREL+:2] = FREL_ON_TX;
        end
        12: begin
          // Fast release with t_free
          bad[E_T_FREE]   = 1'b1;
          bad[E_FREL+:2]  = FREL_ON_ACK;
          good            = bad;
          good[E_FREL+:2] = FREL_NONE;
        end
        13: begin
          // CompAck under FREL_ON_TX in msg0, against msg1
          bad[E_T_FREE]    = 1'b0;
          bad[E_FREL+:2]   = FREL_ON_TX;
          bad[E_MSG0+:14]  = tmsg(OQ_FAB_RSP, OP_COMP_ACK, 2'd2);
          good             = bad;
          good[E_MSG0+:14] = tmsg(OQ_NONE, OP_NOP, 2'd0);
          good[E_MSG1+:14] = bad[E_MSG0+:14];
        end
        14: begin
          // Two tracker actions, against one
          bad[E_T_ALLOC]  = 1'b1;
          bad[E_T_WAIT]   = $urandom_range(0, 1);
          bad[E_T_PARK]   = !bad[E_T_WAIT];
          good            = bad;
          good[E_T_ALLOC] = 1'b0;
        end
        16: begin
          // Filter code that is not defined, against the last one
          bad[E_SF_OP+:4]  = 4'($urandom_range(int'(SF_SET_TRK) + 1, 15));
          good[E_SF_OP+:4] = SF_SET_TRK;
        end
        default: begin
          bad[E_T_ALLOC] = 1'b0;
          bad[E_T_WAIT]  = 1'b1;
          bad[E_T_PARK]  = 1'b1;
          good           = bad;
          good[E_T_WAIT] = 1'b0;
        end
      endcase
      write_entry(index, bad);
      expect_entry(index, held);
      write_entry(index, good);
      expect_entry(index, good);
      held = good;
    end
  endtask

  task automatic expect_engine(input bit running);
    bus_idle();
    if (en !== running) fail("engine enable", $sformatf("%0d", running), $sformatf("%b", en));
  endtask

  task automatic expect_tbl_stat(input bit refused, input int index);
    expect_read(A_TBL_STAT, refused ? (32'h1 | (32'(index) << TBL_STAT_INDEX_LSB)) : 32'h0, 0,
                1'b0);
  endtask

  // A refused row is not written, advances the index without PSLVERR, sets
  // TBL_STAT with the first refused index, logs a table error and stops the
  // engine until TBL_STAT is cleared. A row one bit short of the rule is
  // written.
  task automatic test_refuse();
    int          first;
    int          second;
    int          step_idx;
    logic [63:0] good;
    logic [63:0] bad;
    logic [63:0] near;
    int          clear_bit[3];

    first = $urandom_range(0, DEPTH - 1);
    second = (first + $urandom_range(1, DEPTH - 1)) % DEPTH;
    good = refused_row();
    good[E_T_HOLD] = 1'b0;
    write_entry(first, good);
    expect_tbl_stat(1'b0, 0);

    // First refused row
    bad = refused_row();
    write_entry(first, bad);
    expect_read(A_TBL_ADDR, 32'((first + 1) % DEPTH), 0, 1'b0);
    expect_entry(first, good);
    expect_tbl_stat(1'b1, first);
    expect_read(A_ERR_STAT, V_ERR_STAT_TBL, 0, 1'b0);
    expect_read(A_ERR_INFO, V_ERR_TYPE_TBL | (32'(first) << ERR_INFO_TIDX_LSB), 0, 1'b0);
    expect_read(A_ERR_CNT, 32'd0, 0, 1'b0);

    // A second one keeps the first index and is counted
    write_entry(second, refused_row());
    expect_tbl_stat(1'b1, first);
    expect_read(A_ERR_CNT, 32'd1, 0, 1'b0);

    // One bit short of the rule
    clear_bit = '{E_VLD, E_T_HOLD, -1};
    for (int i = 0; i < 3; i++) begin
      near = refused_row();
      if (clear_bit[i] >= 0) begin
        near[clear_bit[i]] = 1'b0;
      end else begin
        near[E_T_FREE]  = 1'b1;
        near[E_T_ALLOC] = 1'b0;
        near[E_T_WAIT]  = 1'b0;
        near[E_T_PARK]  = 1'b0;
      end
      write_entry(second, near);
      expect_entry(second, near);
    end
    expect_tbl_stat(1'b1, first);
    expect_read(A_ERR_CNT, 32'd1, 0, 1'b0);

    // Each other kind of the rule, refused, and a row just outside it
    refused_kinds(second, near);
    expect_tbl_stat(1'b1, first);
    expect_read(A_ERR_CNT, 32'(1 + N_KINDS), 0, 1'b0);

    // The engine stays stopped and the window open, with the interrupt
    expect_write(A_CTRL, V_CTRL_RUN, 1'b0);
    expect_read(A_STATUS, V_STATUS_STOPPED, 0, 1'b0);
    expect_engine(1'b0);
    expect_write(A_ERR_IRQ_EN, V_IRQ_EN_TBL, 1'b0);
    bus_idle();
    if (irq !== 1'b1) fail("interrupt of a refused row", "1", $sformatf("%b", irq));
    expect_write(A_ERR_STAT, V_ERR_STAT_TBL, 1'b0);
    bus_idle();
    if (irq !== 1'b0) fail("interrupt after the clear", "0", $sformatf("%b", irq));
    expect_read(A_ERR_INFO, 32'h0, 0, 1'b0);
    expect_tbl_stat(1'b1, first);
    expect_engine(1'b0);

    // Clearing TBL_STAT lets the engine run
    expect_write(A_TBL_STAT, 32'h1, 1'b0);
    expect_tbl_stat(1'b0, 0);
    expect_read(A_STATUS, V_STATUS_RUNNING, 0, 1'b0);
    expect_engine(1'b1);

    // A row refused while the window is closed gets PSLVERR only
    expect_write(A_TBL_ADDR, 32'(second), 1'b0);
    expect_write(A_TBL_DATA_LO, bad[31:0], 1'b0);
    expect_write(A_TBL_DATA_HI, bad[63:32], 1'b1);
    expect_tbl_stat(1'b0, 0);
    expect_engine(1'b1);

    // A reload at quiesce step 3 is not released by a write of QSC
    step_idx = $urandom_range(0, DEPTH - 1);
    expect_write(A_QSC, V_QSC_STEP3, 1'b0);
    bus_idle();
    repeat (QSC_SETTLE) @(negedge clk);
    expect_read(A_STATUS, V_STATUS_RUNNING | 32'h80, 0, 1'b0);
    write_entry(step_idx, refused_row());
    expect_tbl_stat(1'b1, step_idx);
    expect_engine(1'b0);
    expect_write(A_QSC, 32'h0, 1'b0);
    bus_idle();
    repeat (QSC_SETTLE) @(negedge clk);
    expect_read(A_STATUS, V_STATUS_STOPPED, 0, 1'b0);
    expect_engine(1'b0);
    expect_write(A_TBL_STAT, 32'h1, 1'b0);
    expect_read(A_STATUS, V_STATUS_RUNNING, 0, 1'b0);
    expect_engine(1'b1);
    bus_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Peer-absent window
  // ---------------------------------------------------------------------------

  task automatic expect_absent(input string what, input bit value);
    if (peer_absent !== value)
      fail({what, ": peer-absent output"}, $sformatf("%0d", value), $sformatf("%b", peer_absent));
  endtask

  task automatic reset_link_down();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    lnk_up  = 1'b0;
    rst_n   = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // CTRL.PEER_ABSENT resets clear, is set and cleared by software while the
  // link has not been up, and is cleared at the first edge at which i_lnk_up
  // is high. Once the link has been up, a write of one is dropped, also in
  // the cycle of that first edge. The other CTRL fields are written as usual.
  task automatic test_peer_absent();
    logic [31:0] run;
    run = V_CTRL_RUN | V_CTRL_NODE;
    reset_link_down();

    // Reset value
    expect_read(A_CTRL, 32'h0, 0, 1'b0);
    expect_read(A_STATUS, V_STATUS_STOPPED & ~V_STATUS_LNK_UP, 0, 1'b0);
    expect_absent("after reset", 1'b0);

    // Set with the enable, read back, cleared and set again by software
    expect_write(A_CTRL, run | V_CTRL_ABSENT, 1'b0);
    expect_read(A_CTRL, run | V_CTRL_ABSENT, 0, 1'b0);
    expect_absent("set", 1'b1);
    expect_engine(1'b1);
    expect_write(A_CTRL, run, 1'b0);
    expect_read(A_CTRL, run, 0, 1'b0);
    expect_absent("cleared by software", 1'b0);
    expect_write(A_CTRL, run | V_CTRL_ABSENT, 1'b0);
    repeat (20) @(negedge clk);
    expect_read(A_CTRL, run | V_CTRL_ABSENT, 0, 1'b0);
    expect_absent("held while the link is down", 1'b1);

    // One cycle of link up clears it at that edge
    bus_idle();
    lnk_up = 1'b1;
    #4;
    expect_absent("before the first edge with the link up", 1'b1);
    @(posedge clk);
    #1;
    expect_absent("after the first edge with the link up", 1'b0);
    @(negedge clk);
    lnk_up = 1'b0;
    expect_read(A_CTRL, run, 0, 1'b0);
    expect_engine(1'b1);

    // A write of one after the link has been up is dropped
    expect_write(A_CTRL, V_CTRL_NODE | V_CTRL_ABSENT, 1'b0);
    expect_read(A_CTRL, V_CTRL_NODE, 0, 1'b0);
    expect_absent("written after the link was up", 1'b0);

    // Reset clears it again
    expect_write(A_CTRL, run | V_CTRL_ABSENT, 1'b0);
    reset_link_down();
    expect_read(A_CTRL, 32'h0, 0, 1'b0);
    expect_absent("after a second reset", 1'b0);

    // A write of one whose edge is the first edge with the link up
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = A_CTRL;
    pwdata  = run | V_CTRL_ABSENT;
    @(negedge clk);
    penable = 1'b1;
    lnk_up  = 1'b1;
    #4;
    if (pready !== 1'b1) fail("PREADY of the CTRL write", "1", $sformatf("%b", pready));
    @(posedge clk);
    #1;
    expect_absent("written at the first edge with the link up", 1'b0);
    bus_idle();
    expect_read(A_CTRL, run, 0, 1'b0);
    expect_engine(1'b1);
    bus_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "access";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    lnk_up  = 1'b1;
    rst_n   = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "access":       test_access();
      "window":       test_window();
      "reset_access": test_reset_access();
      "refuse":       test_refuse();
      "peer_absent":  test_peer_absent();
      default:        fail("test name", "a known test", test_name);
    endcase

    if (errors == 0) begin
      $display("PASS %s seed=%0d cycles=%0d", test_name, seed, cycle);
    end else begin
      $display("FAIL %s seed=%0d errors=%0d", test_name, seed, errors);
    end
    $finish;
  end

  initial begin
    #1_000_000;
    $display("FAIL %s seed=%0d time-out", test_name, seed);
    $finish;
  end

endmodule

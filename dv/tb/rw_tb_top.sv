// =============================================================================
// rw_tb_top.sv
// System testbench top, two sockets or three (RW_TB_S3)
// =============================================================================

`timescale 1ns / 1ns

module rw_tb_top;

  import rw_cfg_pkg::*;
  import rw_pkg::*;
  import rw_csr_pkg::*;
  import rw_tb_pkg::*;

  localparam int APB_TIMEOUT = 200;
  localparam int RESET_CYCLES = 10;

  // ---------------------------------------------------------------------------
  // Clock, reset, cycle count
  // ---------------------------------------------------------------------------

  logic   clk;
  logic   rst_n[BRIDGES];
  longint cyc;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // ---------------------------------------------------------------------------
  // Bridge ports
  // ---------------------------------------------------------------------------

  logic                     fab_rx_req_vld[BRIDGES];
  rw_fab_req_t              fab_rx_req    [BRIDGES];
  logic                     fab_rx_req_crd[BRIDGES];
  logic                     fab_rx_snp_vld[BRIDGES];
  rw_fab_snp_t              fab_rx_snp    [BRIDGES];
  logic                     fab_rx_snp_crd[BRIDGES];
  logic                     fab_rx_rsp_vld[BRIDGES];
  rw_fab_rsp_t              fab_rx_rsp    [BRIDGES];
  logic                     fab_rx_rsp_crd[BRIDGES];
  logic                     fab_rx_dat_vld[BRIDGES];
  rw_fab_dat_t              fab_rx_dat    [BRIDGES];
  logic                     fab_rx_dat_crd[BRIDGES];
  logic                     fab_tx_req_vld[BRIDGES];
  rw_fab_req_t              fab_tx_req    [BRIDGES];
  logic                     fab_tx_req_crd[BRIDGES];
  logic                     fab_tx_snp_vld[BRIDGES];
  rw_fab_snp_t              fab_tx_snp    [BRIDGES];
  logic                     fab_tx_snp_crd[BRIDGES];
  logic                     fab_tx_rsp_vld[BRIDGES];
  rw_fab_rsp_t              fab_tx_rsp    [BRIDGES];
  logic                     fab_tx_rsp_crd[BRIDGES];
  logic                     fab_tx_dat_vld[BRIDGES];
  rw_fab_dat_t              fab_tx_dat    [BRIDGES];
  logic                     fab_tx_dat_crd[BRIDGES];
  logic                     lnk_tx_hdr_vld[BRIDGES];
  rw_hflit_t                lnk_tx_hdr    [BRIDGES];
  logic                     lnk_tx_hdr_rdy[BRIDGES];
  logic                     lnk_tx_dat_vld[BRIDGES];
  logic        [FLIT_W-1:0] lnk_tx_dat    [BRIDGES];
  rw_dtag_t                 lnk_tx_dtag   [BRIDGES];
  logic                     lnk_tx_dat_rdy[BRIDGES];
  logic                     lnk_rx_hdr_vld[BRIDGES];
  rw_hflit_t                lnk_rx_hdr    [BRIDGES];
  logic                     lnk_rx_dat_vld[BRIDGES];
  logic        [FLIT_W-1:0] lnk_rx_dat    [BRIDGES];
  rw_dtag_t                 lnk_rx_dtag   [BRIDGES];
  logic                     lnk_up        [BRIDGES];
  logic                     psel          [BRIDGES];
  logic                     penable       [BRIDGES];
  logic                     pwrite        [BRIDGES];
  logic        [      11:0] paddr         [BRIDGES];
  logic        [      31:0] pwdata        [BRIDGES];
  logic        [      31:0] prdata        [BRIDGES];
  logic                     pready        [BRIDGES];
  logic                     pslverr       [BRIDGES];
  logic                     irq           [BRIDGES];
  logic                     trc_vld       [BRIDGES];
  rw_trc_t                  trc           [BRIDGES];

  for (genvar s = 0; s < BRIDGES; s++) begin : g_sock
    rw_ccb u_ccb (
      .i_clk           (clk),
      .i_rst_n         (rst_n[s]),
      .i_fab_rx_req_vld(fab_rx_req_vld[s]),
      .i_fab_rx_req    (fab_rx_req[s]),
      .o_fab_rx_req_crd(fab_rx_req_crd[s]),
      .i_fab_rx_snp_vld(fab_rx_snp_vld[s]),
      .i_fab_rx_snp    (fab_rx_snp[s]),
      .o_fab_rx_snp_crd(fab_rx_snp_crd[s]),
      .i_fab_rx_rsp_vld(fab_rx_rsp_vld[s]),
      .i_fab_rx_rsp    (fab_rx_rsp[s]),
      .o_fab_rx_rsp_crd(fab_rx_rsp_crd[s]),
      .i_fab_rx_dat_vld(fab_rx_dat_vld[s]),
      .i_fab_rx_dat    (fab_rx_dat[s]),
      .o_fab_rx_dat_crd(fab_rx_dat_crd[s]),
      .o_fab_tx_req_vld(fab_tx_req_vld[s]),
      .o_fab_tx_req    (fab_tx_req[s]),
      .i_fab_tx_req_crd(fab_tx_req_crd[s]),
      .o_fab_tx_snp_vld(fab_tx_snp_vld[s]),
      .o_fab_tx_snp    (fab_tx_snp[s]),
      .i_fab_tx_snp_crd(fab_tx_snp_crd[s]),
      .o_fab_tx_rsp_vld(fab_tx_rsp_vld[s]),
      .o_fab_tx_rsp    (fab_tx_rsp[s]),
      .i_fab_tx_rsp_crd(fab_tx_rsp_crd[s]),
      .o_fab_tx_dat_vld(fab_tx_dat_vld[s]),
      .o_fab_tx_dat    (fab_tx_dat[s]),
      .i_fab_tx_dat_crd(fab_tx_dat_crd[s]),
      .o_lnk_tx_hdr_vld(lnk_tx_hdr_vld[s]),
      .o_lnk_tx_hdr    (lnk_tx_hdr[s]),
      .i_lnk_tx_hdr_rdy(lnk_tx_hdr_rdy[s]),
      .o_lnk_tx_dat_vld(lnk_tx_dat_vld[s]),
      .o_lnk_tx_dat    (lnk_tx_dat[s]),
      .o_lnk_tx_dtag   (lnk_tx_dtag[s]),
      .i_lnk_tx_dat_rdy(lnk_tx_dat_rdy[s]),
      .i_lnk_rx_hdr_vld(lnk_rx_hdr_vld[s]),
      .i_lnk_rx_hdr    (lnk_rx_hdr[s]),
      .i_lnk_rx_dat_vld(lnk_rx_dat_vld[s]),
      .i_lnk_rx_dat    (lnk_rx_dat[s]),
      .i_lnk_rx_dtag   (lnk_rx_dtag[s]),
      .i_lnk_up        (lnk_up[s]),
      .i_psel          (psel[s]),
      .i_penable       (penable[s]),
      .i_pwrite        (pwrite[s]),
      .i_paddr         (paddr[s]),
      .i_pwdata        (pwdata[s]),
      .o_prdata        (prdata[s]),
      .o_pready        (pready[s]),
      .o_pslverr       (pslverr[s]),
      .o_irq           (irq[s])
`ifdef RW_TRACE,
      .o_trc_vld       (trc_vld[s]),
      .o_trc           (trc[s])
`endif
    );

`ifndef RW_TRACE
    assign trc_vld[s] = 1'b0;
    assign trc[s]     = '0;
`endif
  end

  // ---------------------------------------------------------------------------
  // Environment cycle
  // ---------------------------------------------------------------------------

  // The sequence changes env_on and rst_want at the rising edge, and this
  // loop applies them at the next falling edge, so the first cycle after
  // reset carries inputs from the environment and the APB task alike.
  rw_tb_env env;
  bit       env_on;
  bit       rst_want    [BRIDGES];
  bit       link_cut;
  tb_bout_t snap        [BRIDGES];
  tb_bin_t  drive       [BRIDGES];
  bit       snap_trc_vld[BRIDGES];
  rw_trc_t  snap_trc    [BRIDGES];

  // The first event that a bridge admits after its reset alone, which a
  // test can require to be on one line (+first_line)
  bit       first_watch [BRIDGES];
  rw_trc_t  first_record[BRIDGES];

  // A system reset whose link trains late holds the link down until a time
  // of the timeline (+link_up_at, never when negative). No bridge may offer
  // a link flit meanwhile, because only local lines are used before then.
  bit       link_wait;
  longint   link_up_at;
  bit       link_early  [BRIDGES];

  // Link seen up since the bridge's reset, which clears CTRL.PEER_ABSENT
  bit       link_seen   [BRIDGES];

  // Transfers offered to a bridge while it is in reset, on lines no model
  // uses. Every port must ignore them.
  localparam rw_addr_t PROBE_BASE = STREAM_BASE + 40'h8000;
  int probe_bridge = -1;

  function automatic void probe_inputs(int b);
    rw_lhdr_t hdr;
    rw_addr_t side;
    side                       = (b % 2 == 0) ? 40'd0 : 40'd1;
    drive[b].fab_rx_req_vld    = 1'b1;
    drive[b].fab_rx_req        = '0;
    drive[b].fab_rx_req.op     = OP_RD_SHARED;
    drive[b].fab_rx_req.addr   = PROBE_BASE + (40'd1 - side);
    drive[b].fab_rx_req.id     = 20'd1;
    drive[b].fab_rx_snp_vld    = 1'b1;
    drive[b].fab_rx_snp        = '0;
    drive[b].fab_rx_snp.op     = OP_SNP_UNIQUE;
    drive[b].fab_rx_snp.addr   = PROBE_BASE + side;
    drive[b].fab_rx_snp.src    = HOME_NODE;
    drive[b].fab_rx_snp.id     = 20'd2;
    drive[b].fab_rx_rsp_vld    = 1'b1;
    drive[b].fab_rx_rsp        = '0;
    drive[b].fab_rx_rsp.op     = OP_COMP_ACK;
    drive[b].fab_rx_rsp.tgt    = BRIDGE_NODE;
    drive[b].fab_rx_dat_vld    = 1'b1;
    drive[b].fab_rx_dat        = '0;
    drive[b].fab_rx_dat.op     = OP_WR_DATA;
    drive[b].fab_rx_dat.tgt    = BRIDGE_NODE;
    hdr                        = '0;
    hdr.vld                    = 1'b1;
    hdr.vc                     = VC_REQ;
    hdr.op                     = OP_RD_SHARED;
    hdr.addr                   = PROBE_BASE + side;
    drive[b].lnk_rx_hdr_vld    = 1'b1;
    drive[b].lnk_rx_hdr        = '0;
    drive[b].lnk_rx_hdr.crd    = '1;
    drive[b].lnk_rx_hdr.hdr[0] = hdr;
    drive[b].lnk_rx_dat_vld    = 1'b1;
    drive[b].lnk_rx_dtag       = '0;
  endfunction

  function automatic void idle_inputs();
    for (int b = 0; b < BRIDGES; b++) begin
      drive[b]                = '{default: '0};
      drive[b].lnk_tx_hdr_rdy = 1'b1;
      drive[b].lnk_tx_dat_rdy = 1'b1;
    end
  endfunction

  function automatic void apply_inputs();
    for (int b = 0; b < BRIDGES; b++) begin
      fab_rx_req_vld[b] = drive[b].fab_rx_req_vld;
      fab_rx_req[b]     = drive[b].fab_rx_req;
      fab_rx_snp_vld[b] = drive[b].fab_rx_snp_vld;
      fab_rx_snp[b]     = drive[b].fab_rx_snp;
      fab_rx_rsp_vld[b] = drive[b].fab_rx_rsp_vld;
      fab_rx_rsp[b]     = drive[b].fab_rx_rsp;
      fab_rx_dat_vld[b] = drive[b].fab_rx_dat_vld;
      fab_rx_dat[b]     = drive[b].fab_rx_dat;
      fab_tx_req_crd[b] = drive[b].fab_tx_crd[CH_REQ];
      fab_tx_snp_crd[b] = drive[b].fab_tx_crd[CH_SNP];
      fab_tx_rsp_crd[b] = drive[b].fab_tx_crd[CH_RSP];
      fab_tx_dat_crd[b] = drive[b].fab_tx_crd[CH_DAT];
      lnk_tx_hdr_rdy[b] = drive[b].lnk_tx_hdr_rdy;
      lnk_tx_dat_rdy[b] = drive[b].lnk_tx_dat_rdy;
      lnk_rx_hdr_vld[b] = drive[b].lnk_rx_hdr_vld;
      lnk_rx_hdr[b]     = drive[b].lnk_rx_hdr;
      lnk_rx_dat_vld[b] = drive[b].lnk_rx_dat_vld;
      lnk_rx_dat[b]     = drive[b].lnk_rx_dat;
      lnk_rx_dtag[b]    = drive[b].lnk_rx_dtag;
    end
  endfunction

  // Outputs are sampled just before the rising edge, once the inputs driven
  // after the falling edge have settled, so the sample is what the edge takes
  function automatic void sample_outputs();
    for (int b = 0; b < BRIDGES; b++) begin
      snap[b].fab_rx_crd[CH_REQ] = fab_rx_req_crd[b];
      snap[b].fab_rx_crd[CH_SNP] = fab_rx_snp_crd[b];
      snap[b].fab_rx_crd[CH_RSP] = fab_rx_rsp_crd[b];
      snap[b].fab_rx_crd[CH_DAT] = fab_rx_dat_crd[b];
      snap[b].fab_tx_req_vld     = fab_tx_req_vld[b];
      snap[b].fab_tx_req         = fab_tx_req[b];
      snap[b].fab_tx_snp_vld     = fab_tx_snp_vld[b];
      snap[b].fab_tx_snp         = fab_tx_snp[b];
      snap[b].fab_tx_rsp_vld     = fab_tx_rsp_vld[b];
      snap[b].fab_tx_rsp         = fab_tx_rsp[b];
      snap[b].fab_tx_dat_vld     = fab_tx_dat_vld[b];
      snap[b].fab_tx_dat         = fab_tx_dat[b];
      snap[b].lnk_tx_hdr_vld     = lnk_tx_hdr_vld[b];
      snap[b].lnk_tx_hdr         = lnk_tx_hdr[b];
      snap[b].lnk_tx_dat_vld     = lnk_tx_dat_vld[b];
      snap[b].lnk_tx_dat         = lnk_tx_dat[b];
      snap[b].lnk_tx_dtag        = lnk_tx_dtag[b];
      snap_trc_vld[b]            = trc_vld[b];
      snap_trc[b]                = trc[b];
    end
  endfunction

  function automatic bit any_running();
    for (int b = 0; b < BRIDGES; b++) begin
      if (rst_n[b]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Reset is driven low from time zero, because the loop below first applies
  // rst_want at the first falling edge, after the first rising edge
  initial begin
    env_on = 1'b0;
    for (int b = 0; b < BRIDGES; b++) begin
      rst_n[b]  = 1'b0;
      lnk_up[b] = 1'b0;
    end
    idle_inputs();
    apply_inputs();
    sample_outputs();
    // A link is up while both its bridges are out of reset and no reset of
    // one bridge alone has cut it
    forever begin
      @(negedge clk);
      for (int b = 0; b < BRIDGES; b++) begin
        rst_n[b] = !rst_want[b];
      end
      env.ref_m.now = cyc;
      if (link_wait && link_up_at >= 0 && env.timeline_at(link_up_at)) begin
        link_wait = 1'b0;
        $display("[%0d] link up late, timeline %0d", cyc, cyc - env.t0);
      end
      for (int b = 0; b < BRIDGES; b++) begin
        lnk_up[b]    = rst_n[b] && rst_n[b^1] && !link_cut && !link_wait && !env.link[b/2].down;
        link_seen[b] = rst_n[b] && (link_seen[b] || lnk_up[b]);
        if (link_wait && rst_n[b] && !link_early[b] &&
            (snap[b].lnk_tx_hdr_vld || snap[b].lnk_tx_dat_vld)) begin
          link_early[b] = 1'b1;
          env.ref_m.error($sformatf("s%0d offered a link flit before its link was up", b));
        end
      end
      if (env_on && any_running()) begin
        for (int b = 0; b < BRIDGES; b++) begin
          env.off[b] = !rst_n[b];
          if (snap_trc_vld[b] && rst_n[b]) begin
            env.trc[b].record(snap_trc[b]);
            if (first_watch[b]) begin
              first_record[b] = snap_trc[b];
              first_watch[b]  = 1'b0;
            end
          end
        end
        env.step(cyc, snap, drive);
      end else begin
        for (int b = 0; b < BRIDGES; b++) begin
          if (rst_n[b] && env != null) begin
            env.count_credits(b, snap[b]);
            // A late answer can retire after the models went quiet
            if (snap_trc_vld[b] && env.finished) begin
              env.trc[b].record(snap_trc[b]);
            end
          end
        end
        idle_inputs();
      end
      if (probe_bridge >= 0 && !rst_n[probe_bridge]) begin
        probe_inputs(probe_bridge);
      end
      apply_inputs();
      #(CLK_PERIOD / 2 - 1);
      sample_outputs();
      for (int b = 0; b < BRIDGES; b++) begin
        if (env_on && !rst_want[b] && env.cut_now(b, snap[b])) begin
          rst_want[b] = 1'b1;
          rst_n[b]    = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  // After one access times out the bridge is not accessed again, so a dead
  // register port ends the test quickly
  bit apb_dead[BRIDGES];

  task automatic apb_xfer(input int s, input bit write, input logic [11:0] addr,
                          input logic [31:0] wdata, output logic [31:0] rdata);
    int waited;
    rdata = '0;
    if (apb_dead[s]) begin
      return;
    end
    @(negedge clk);
    psel[s]    = 1'b1;
    penable[s] = 1'b0;
    pwrite[s]  = write;
    paddr[s]   = addr;
    pwdata[s]  = wdata;
    @(negedge clk);
    penable[s] = 1'b1;
    waited     = 0;
    forever begin
      #(CLK_PERIOD / 2 - 1);
      if (pready[s]) begin
        break;
      end
      if (waited++ > APB_TIMEOUT) begin
        env.ref_m.error($sformatf(
                        "s%0d APB: no PREADY for %s of %h in %0d cycles",
                        s,
                        write ? "write" : "read",
                        addr,
                        APB_TIMEOUT
                        ));
        apb_dead[s] = 1'b1;
        break;
      end
      @(negedge clk);
    end
    rdata = prdata[s];
    if (pready[s] && pslverr[s]) begin
      env.ref_m.error($sformatf("s%0d APB: PSLVERR on %s of %h", s, write ? "write" : "read", addr
                      ));
    end
  endtask

  // Transfers run back to back, so the bus is released only at the end of a
  // sequence of accesses
  task automatic apb_idle(input int s);
    @(negedge clk);
    psel[s]    = 1'b0;
    penable[s] = 1'b0;
  endtask

  task automatic apb_write(input int s, input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    apb_xfer(s, 1'b1, addr, data, unused);
  endtask

  task automatic apb_read(input int s, input logic [11:0] addr, output logic [31:0] data);
    apb_xfer(s, 1'b0, addr, '0, data);
  endtask

  // ---------------------------------------------------------------------------
  // Table load
  // ---------------------------------------------------------------------------

  logic  [TBL_W-1:0] table_image [TBL_DEPTH];
  logic  [TBL_W-1:0] reload_image[TBL_DEPTH];
  string             table_path;

  function automatic bit read_table();
    int fd;
    fd = $fopen(table_path, "r");
    if (fd == 0) begin
      env.ref_m.error($sformatf("table image %s cannot be opened", table_path));
      return 1'b0;
    end
    $fclose(fd);
    for (int index = 0; index < TBL_DEPTH; index++) begin
      table_image[index] = {TBL_W{1'b1}};
    end
    $readmemh(table_path, table_image);
    return 1'b1;
  endfunction

  function automatic logic [31:0] ctrl_word(int s, bit table_valid, bit enable,
                                            bit peer_absent = 1'b0);
    logic [31:0] word;
    word                                   = '0;
    word[CTRL_NODE_ID_LSB+:CTRL_NODE_ID_W] = bridge_node(s);
    word[CTRL_TBL_VLD_LSB]                 = table_valid;
    word[CTRL_EN_LSB]                      = enable;
    word[CTRL_PEER_ABSENT_LSB]             = peer_absent;
    return (s >= 0) ? word : '0;
  endfunction

  // CTRL as software wrote it, with PEER_ABSENT cleared once the link has
  // been up since the bridge's reset
  task automatic ctrl_check(input int s, input logic [31:0] written, input string what);
    logic [31:0] word;
    logic [31:0] want;
    want                       = written;
    want[CTRL_PEER_ABSENT_LSB] = written[CTRL_PEER_ABSENT_LSB] && !link_seen[s];
    apb_read(s, REG_CTRL, word);
    apb_idle(s);
    if (word != want) begin
      env.ref_m.error($sformatf("s%0d CTRL reads %h %s, expected %h", s, word, what, want));
    end
  endtask

  // The window index advances after every high word, written or read
  task automatic load_table(input int s, input bit read_back);
    logic [     31:0] word;
    logic [     31:0] high;
    logic [TBL_W-1:0] entry;
    int               mismatches;

    apb_write(s, REG_TBL_ADDR, '0);
    for (int index = 0; index < TBL_DEPTH && !apb_dead[s]; index++) begin
      entry = table_image[index];
      apb_write(s, REG_TBL_DATA_LO, entry[31:0]);
      apb_write(s, REG_TBL_DATA_HI, entry[63:32]);
    end

    if (read_back) begin
      mismatches = 0;
      apb_write(s, REG_TBL_ADDR, '0);
      for (int index = 0; index < TBL_DEPTH && !apb_dead[s]; index++) begin
        entry = table_image[index];
        apb_read(s, REG_TBL_DATA_LO, word);
        apb_read(s, REG_TBL_DATA_HI, high);
        if ({high, word} != entry) begin
          mismatches++;
          if (mismatches <= 5) begin
            env.ref_m.error(
                $sformatf("s%0d table entry %0d reads %h, loaded %h", s, index, {high, word}, entry
                ));
          end
        end
      end
      $display("s%0d table read back: %0d entries, %0d mismatches", s, TBL_DEPTH, mismatches);
    end
  endtask

  // After a reset of the bridge alone software opens the peer-absent window
  // with the enable (interface specification, section 8)
  task automatic boot(input int s, input bit read_back, input bit peer_absent = 1'b0);
    logic [31:0] word;

    apb_read(s, REG_ID, word);
    if (word != ID_VALUE) begin
      env.ref_m.error($sformatf("s%0d ID reads %h, expected %h", s, word, ID_VALUE));
    end
    apb_write(s, REG_CTRL, ctrl_word(s, 1'b0, 1'b0));
    apb_read(s, REG_STATUS, word);
    if (!word[STATUS_TBL_WIN_LSB]) begin
      env.ref_m.error($sformatf("s%0d table window closed with the engine disabled", s));
    end

    load_table(s, read_back);
    apb_write(s, REG_CTRL, ctrl_word(s, 1'b1, 1'b1, peer_absent));
    if (peer_absent) begin
      ctrl_check(s, ctrl_word(s, 1'b1, 1'b1, 1'b1), "after the boot");
    end
    for (int poll = 0; poll < 64; poll++) begin
      apb_read(s, REG_STATUS, word);
      if (!word[STATUS_SF_INIT_BUSY_LSB]) begin
        break;
      end
      apb_idle(s);
      repeat (SF_SETS / 8) @(negedge clk);
    end
    if (word[STATUS_SF_INIT_BUSY_LSB]) begin
      env.ref_m.error($sformatf("s%0d filter sweep did not finish", s));
    end
    apb_idle(s);
  endtask

  // ---------------------------------------------------------------------------
  // Register sequencer
  // ---------------------------------------------------------------------------

  // A task with timing controls is inlined at each of its calls, and the
  // copies of the APB tasks made the conversion of this testbench slow. The
  // software procedures below therefore queue their accesses with
  // functions, and one process per bridge carries the queue out.
  typedef enum int {
    SEQ_WRITE,
    SEQ_READ,
    SEQ_ENTRY_WRITE,
    SEQ_ENTRY_READ,
    SEQ_POLL,
    SEQ_IRQ,
    SEQ_IDLE,
    SEQ_QSC,
    SEQ_QUIESCED,
    SEQ_SUMMARY
  } seq_kind_e;

  // A read checks the bits set in mask against value. An entry read checks
  // against saved slot from instead when from is not negative, and save
  // names the slot that keeps what was read. A poll reads STATUS until bit
  // lsb equals value[0].
  typedef struct {
    seq_kind_e        kind;
    logic [11:0]      addr;
    logic [TBL_W-1:0] value;
    logic [TBL_W-1:0] mask;
    int               index;
    int               save;
    int               from;
    bit               bulk;
    int               lsb;
    int               polls;
    int               cycles;
    int               gap;
    bit               stop;
    string            what;
    string            note;
  } seq_op_t;

  localparam int SEQ_SLOTS = 4;

  seq_op_t          seq_q      [BRIDGES][$];
  logic [TBL_W-1:0] seq_saved  [BRIDGES][SEQ_SLOTS];
  bit               seq_ok     [BRIDGES];
  bit               seq_req    [BRIDGES];
  int               seq_entries[BRIDGES];
  int               seq_misses [BRIDGES];
  int               seq_busy;

  function automatic seq_op_t seq_op(seq_kind_e kind, logic [11:0] addr, logic [TBL_W-1:0] value,
                                     logic [TBL_W-1:0] mask, string what);
    seq_op_t op;
    op.kind   = kind;
    op.addr   = addr;
    op.value  = value;
    op.mask   = mask;
    op.index  = 0;
    op.save   = -1;
    op.from   = -1;
    op.bulk   = 1'b0;
    op.lsb    = 0;
    op.polls  = 0;
    op.cycles = 0;
    op.gap    = 0;
    op.stop   = 1'b0;
    op.what   = what;
    op.note   = "";
    return op;
  endfunction

  // Queue builders
  function automatic void seq_write(int s, logic [11:0] addr, logic [31:0] data);
    seq_q[s].push_back(seq_op(SEQ_WRITE, addr, TBL_W'(data), '0, ""));
  endfunction

  function automatic void seq_expect(int s, logic [11:0] addr, logic [31:0] value, string what,
                                     logic [31:0] mask = '1);
    seq_q[s].push_back(seq_op(SEQ_READ, addr, TBL_W'(value), TBL_W'(mask), what));
  endfunction

  function automatic void seq_save(int s, logic [11:0] addr, int slot);
    seq_op_t op;
    op      = seq_op(SEQ_READ, addr, '0, '0, "");
    op.save = slot;
    seq_q[s].push_back(op);
  endfunction

  function automatic void seq_idle(int s);
    seq_q[s].push_back(seq_op(SEQ_IDLE, '0, '0, '0, ""));
  endfunction

  // The interrupt against ERR_IRQ_EN.TBL, or against level when follow is
  // clear
  function automatic void seq_irq(int s, bit follow, bit level, string what);
    seq_q[s].push_back(seq_op(SEQ_IRQ, REG_ERR_IRQ_EN, TBL_W'(level),
                              follow ? TBL_W'(1) << ERR_IRQ_EN_TBL_LSB : '0, what));
  endfunction

  function automatic void seq_poll(int s, int lsb, bit value, int polls, int cycles, int gap,
                                   string what, string note = "", bit stop = 1'b0);
    seq_op_t op;
    op        = seq_op(SEQ_POLL, REG_STATUS, TBL_W'(value), '0, what);
    op.lsb    = lsb;
    op.polls  = polls;
    op.cycles = cycles;
    op.gap    = gap;
    op.note   = note;
    op.stop   = stop;
    seq_q[s].push_back(op);
  endfunction

  // Entry reads and writes go through the window at the current TBL_ADDR
  function automatic void seq_entry_write(int s, logic [TBL_W-1:0] entry);
    seq_q[s].push_back(seq_op(SEQ_ENTRY_WRITE, REG_TBL_DATA_LO, entry, '0, ""));
  endfunction

  function automatic void seq_entry_read(int s, int index, logic [TBL_W-1:0] value, bit check,
                                         bit bulk, string what, int save = -1, int from = -1);
    seq_op_t op;
    op       = seq_op(SEQ_ENTRY_READ, REG_TBL_DATA_LO, value, check ? '1 : '0, what);
    op.index = index;
    op.bulk  = bulk;
    op.save  = save;
    op.from  = from;
    seq_q[s].push_back(op);
  endfunction

  // Entry at index, read alone, against a value or a saved slot
  function automatic void seq_entry_at(int s, int index, logic [TBL_W-1:0] value, string what,
                                       int from = -1);
    seq_write(s, REG_TBL_ADDR, 32'(index));
    seq_entry_read(s, index, value, 1'b1, 1'b0, what, -1, from);
  endfunction

  function automatic void seq_entry_save(int s, int index, int slot);
    seq_write(s, REG_TBL_ADDR, 32'(index));
    seq_entry_read(s, index, '0, 1'b0, 1'b0, "", slot);
  endfunction

  function automatic void seq_qsc(int s, int step);
    seq_q[s].push_back(seq_op(SEQ_QSC, REG_QSC, TBL_W'(step), '0, ""));
  endfunction

  function automatic void seq_summary(int s);
    seq_q[s].push_back(seq_op(SEQ_SUMMARY, '0, '0, '0, ""));
  endfunction

  // Sequencer
  function automatic bit seq_writes(seq_kind_e kind);
    return kind inside {SEQ_WRITE, SEQ_ENTRY_WRITE, SEQ_QSC};
  endfunction

  // APB accesses of one operation
  function automatic int seq_parts(seq_op_t op);
    case (op.kind)
      SEQ_WRITE, SEQ_READ, SEQ_QSC, SEQ_POLL: return 1;
      SEQ_ENTRY_WRITE, SEQ_ENTRY_READ:        return 2;
      SEQ_IRQ:                                return (op.mask != 0) ? 1 : 0;
      default:                                return 0;
    endcase
  endfunction

  // Checks once the accesses of an operation are done
  function automatic void seq_finish(int s, seq_op_t op, logic [TBL_W-1:0] data, bit seen);
    logic [TBL_W-1:0] expected;
    bit               level;
    if (op.save >= 0) begin
      seq_saved[s][op.save] = data;
    end
    case (op.kind)
      // Register read
      SEQ_READ: begin
        if ((data[31:0] & op.mask[31:0]) != (op.value[31:0] & op.mask[31:0])) begin
          env.ref_m.error($sformatf("s%0d %s reads %h, expected %h (bits %h)", s, op.what,
                                    data[31:0], op.value[31:0], op.mask[31:0]));
        end
      end

      // A bulk read reports its first five mismatches and counts the rest
      SEQ_ENTRY_READ: begin
        expected = (op.from >= 0) ? seq_saved[s][op.from] : op.value;
        if (op.bulk) begin
          seq_entries[s]++;
        end
        if (op.mask != 0 && data != expected) begin
          if (op.bulk) begin
            seq_misses[s]++;
          end
          if (!op.bulk || seq_misses[s] <= 5) begin
            env.ref_m.error($sformatf("s%0d table entry %0d reads %h, expected %h (%s)", s,
                                      op.index, data, expected, op.what));
          end
        end
      end

      // Read back totals
      SEQ_SUMMARY: begin
        $display("s%0d table read back: %0d entries, %0d mismatches", s, seq_entries[s],
                 seq_misses[s]);
        seq_entries[s] = 0;
        seq_misses[s]  = 0;
      end

      // Interrupt level
      SEQ_IRQ: begin
        level = (op.mask != 0) ? ((data & op.mask) != 0) : op.value[0];
        if (irq[s] !== level) begin
          env.ref_m.error($sformatf("s%0d interrupt %0b, expected %0b %s", s, irq[s], level,
                                    op.what));
        end
      end

      // A failed poll with stop set drops the rest of the queue
      SEQ_POLL: begin
        if (!seen) begin
          env.ref_m.error($sformatf("s%0d %s", s, op.what));
          if (op.stop) begin
            seq_ok[s] = 1'b0;
            seq_q[s].delete();
          end
        end else if (op.note != "") begin
          $display("[%0d] s%0d %s", cyc, s, op.note);
        end
      end

      SEQ_QSC:      env.trc[s].quiesce(int'(op.value));
      SEQ_QUIESCED: env.trc[s].quiesce_idle();
      default:      ;
    endcase
  endfunction

  task automatic seq_run(input int s);
    seq_op_t                op;
    logic    [     31:0]    word;
    logic    [TBL_W-1:0]    data;
    logic    [     11:0]    addr;
    logic    [     31:0]    wdata;
    longint                 start;
    bit                     seen;
    bit                     done;

    while (seq_q[s].size() != 0 && !apb_dead[s]) begin
      op    = seq_q[s].pop_front();
      data  = '0;
      seen  = 1'b0;
      start = cyc;
      done  = (op.kind == SEQ_IDLE);

      // Accesses, repeated while a poll waits
      for (int poll = 0; !done; poll++) begin
        for (int part = 0; part < seq_parts(op); part++) begin
          addr  = (part == 0) ? op.addr : REG_TBL_DATA_HI;
          wdata = (part == 0) ? op.value[31:0] : op.value[63:32];
          apb_xfer(s, seq_writes(op.kind), addr, wdata, word);
          data[32*part+:32] = word;
        end
        if (op.kind == SEQ_POLL) begin
          apb_idle(s);
          seen = (word[op.lsb] == op.value[0]);
          if (!seen) begin
            repeat (op.gap) @(negedge clk);
          end
          done = seen || poll + 1 >= op.polls || apb_dead[s] ||
                 (op.cycles > 0 && cyc - start >= longint'(op.cycles));
        end else begin
          done = 1'b1;
        end
      end
      if (op.kind == SEQ_IDLE) begin
        apb_idle(s);
      end
      seq_finish(s, op, data, seen);
    end

    // The rest of the queue of a dead register port is dropped
    seq_q[s].delete();
  endtask

  // One sequencer process per bridge
  for (genvar s = 0; s < BRIDGES; s++) begin : g_seq
    initial begin
      forever begin
        wait (seq_req[s]);
        seq_run(s);
        seq_req[s] = 1'b0;
        seq_busy--;
      end
    end
  end

  // Every queue carried out, the bridges in parallel
  task automatic seq_go();
    for (int b = 0; b < BRIDGES; b++) begin
      seq_ok[b] = 1'b1;
      if (seq_q[b].size() != 0) begin
        seq_busy++;
        seq_req[b] = 1'b1;
      end
    end
    wait (seq_busy == 0);
  endtask

  function automatic bit seq_all_ok();
    for (int b = 0; b < BRIDGES; b++) begin
      if (!seq_ok[b]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Table images and procedures
  // ---------------------------------------------------------------------------

  // The error change gives the remote RdShared of a free line error code 9,
  // a code the table does not use, so each bridge logs it once the new
  // table runs and the read itself completes as before. The shared change
  // sends a peer RdShared that misses the filter to state A_RDS (grant
  // passed on as shared) in place of A_RD, so a line held nowhere is
  // granted S where it was granted E, and nothing is logged.
  localparam logic [TIDX_W-1:0] RELOAD_ERR_INDEX = {ST_IDLE, EV_H_F_RDS};
  localparam logic [3:0] RELOAD_ERR_CODE = 4'd9;
  localparam logic [TIDX_W-1:0] RELOAD_SHARED_INDEX = {ST_IDLE, 6'(EV_A_L_RDS) + 6'(FST_I)};
  localparam rw_state_t RELOAD_SHARED_STATE = 4'd2;
  localparam int TENT_NXT_LSB = 59;

  // Rows that the load rule refuses, each made from the shipped row at its
  // index: two messages on one queue, a tracker allocated and parked, and a
  // reserved bit set. The first refused index lies in the first half of the
  // table and is not zero, so TBL_STAT.INDEX tells it from a cleared field.
  localparam int REFUSED_ROWS = 3;
  localparam logic [TIDX_W-1:0] REFUSED_INDEX[REFUSED_ROWS] = '{
      {ST_IDLE, EV_H_F_RDU},
      {ST_IDLE, EV_A_L_RDS},
      {4'd7, EV_H_F_RDS}
  };

  typedef enum int {
    IMG_BOOT,
    IMG_CHANGED,
    IMG_REFUSED
  } image_e;

  logic [TBL_W-1:0] refused_image[TBL_DEPTH];
  bit               refused_boot;
  bit               refused_swept;
  string            reset_table;

  function automatic logic [TBL_W-1:0] image_entry(image_e image, int index);
    case (image)
      IMG_CHANGED: return reload_image[index];
      IMG_REFUSED: return refused_image[index];
      default:     return table_image[index];
    endcase
  endfunction

  function automatic bit refused_at(int index);
    for (int row = 0; row < REFUSED_ROWS; row++) begin
      if (index == int'(REFUSED_INDEX[row])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The reload image is the shipped one with the error change or the
  // shared change
  function automatic void make_reload_image(bit shared_change);
    for (int index = 0; index < TBL_DEPTH; index++) begin
      reload_image[index] = table_image[index];
    end
    if (shared_change) begin
      reload_image[RELOAD_SHARED_INDEX][TENT_NXT_LSB+:STATE_W] = RELOAD_SHARED_STATE;
    end else begin
      reload_image[RELOAD_ERR_INDEX][9:6] = RELOAD_ERR_CODE;
    end
  endfunction

  // The refused image is the given one with the refused rows written over
  function automatic void make_refused_image(image_e base);
    rw_tent_t row;
    for (int index = 0; index < TBL_DEPTH; index++) begin
      refused_image[index] = image_entry(base, index);
    end
    for (int index = 0; index < REFUSED_ROWS; index++) begin
      row = rw_tent_t'(table_image[REFUSED_INDEX[index]]);
      case (index)
        0: row.msg1 = row.msg0;
        1: begin
          row.t_alloc = 1'b1;
          row.t_park  = 1'b1;
        end
        default: row.rsvd[0] = 1'b1;
      endcase
      if (!rw_pe_pkg::row_refused(row)) begin
        env.ref_m.error($sformatf("load rule accepts the refused row at index %0d",
                                  REFUSED_INDEX[index]));
      end
      refused_image[REFUSED_INDEX[index]] = row;
    end
  endfunction

  // Entries 0 to count - 1 of an image, without read back
  function automatic void seq_load(int s, image_e image, int count);
    seq_write(s, REG_TBL_ADDR, '0);
    for (int index = 0; index < count; index++) begin
      seq_entry_write(s, image_entry(image, index));
    end
  endfunction

  // Every entry against an image. The refused rows of the refused image are
  // left out, as they keep what the entry held before.
  function automatic void seq_verify(int s, image_e image);
    seq_write(s, REG_TBL_ADDR, '0);
    for (int index = 0; index < TBL_DEPTH; index++) begin
      seq_entry_read(s, index, image_entry(image, index),
                     !(image == IMG_REFUSED && refused_at(index)), 1'b1, "read back");
    end
    seq_summary(s);
  endfunction

  // Registers after a load of the refused image into a bridge whose error
  // log was clear: the first refused index in TBL_STAT and ERR_INFO, every
  // later refusal counted, and the engine stopped with the window open
  function automatic void seq_check_refused(int s);
    logic [31:0] value;
    int          first;
    first = int'(REFUSED_INDEX[0]);

    value                                       = '0;
    value[TBL_STAT_REFUSED_LSB]                 = 1'b1;
    value[TBL_STAT_INDEX_LSB+:TBL_STAT_INDEX_W] = TBL_STAT_INDEX_W'(first);
    seq_expect(s, REG_TBL_STAT, value, "TBL_STAT after a load with refused rows");
    value                                       = '0;
    value[ERR_STAT_TBL_LSB]                     = 1'b1;
    value[ERR_STAT_LOG_VLD_LSB]                 = 1'b1;
    seq_expect(s, REG_ERR_STAT, value, "ERR_STAT after a load with refused rows");
    value                                       = '0;
    value[ERR_INFO_TYPE_LSB+:ERR_INFO_TYPE_W]   = ERR_INFO_TYPE_W'(ERR_TYPE_TBL);
    value[ERR_INFO_TIDX_LSB+:ERR_INFO_TIDX_W]   = ERR_INFO_TIDX_W'(first);
    seq_expect(s, REG_ERR_INFO, value, "ERR_INFO after a load with refused rows");
    seq_expect(s, REG_ERR_CNT, 32'(REFUSED_ROWS - 1), "ERR_CNT after a load with refused rows");
    seq_expect(s, REG_ERR_ADDR_LO, '0, "ERR_ADDR_LO after a table error");
    seq_expect(s, REG_ERR_ADDR_HI, '0, "ERR_ADDR_HI after a table error");
    seq_irq(s, 1'b1, 1'b0, "after a table error");

    value                     = '0;
    value[STATUS_TBL_WIN_LSB] = 1'b1;
    seq_expect(s, REG_STATUS, value, "STATUS with a refused row (EN clear, TBL_WIN set)",
               value | (32'd1 << STATUS_EN_LSB));
    seq_idle(s);
  endfunction

  // Clear TBL_STAT and the table error log, which must then read zero
  function automatic void seq_clear_refused(int s);
    logic [31:0] value;
    value                       = '0;
    value[TBL_STAT_REFUSED_LSB] = 1'b1;
    seq_write(s, REG_TBL_STAT, value);
    seq_expect(s, REG_TBL_STAT, '0, "TBL_STAT after its clear");
    value                       = '0;
    value[ERR_STAT_TBL_LSB]     = 1'b1;
    value[ERR_STAT_LOG_VLD_LSB] = 1'b1;
    seq_write(s, REG_ERR_STAT, value);
    seq_expect(s, REG_ERR_STAT, '0, "ERR_STAT after its clear");
    seq_expect(s, REG_ERR_INFO, '0, "ERR_INFO after the log clear");
    seq_expect(s, REG_ERR_CNT, '0, "ERR_CNT after the log clear");
    seq_idle(s);
    seq_irq(s, 1'b0, 1'b0, "after the table error clear");
  endfunction

  function automatic void seq_sweep(int s);
    seq_poll(s, STATUS_SF_INIT_BUSY_LSB, 1'b0, 64, 0, SF_SETS / 8, "filter sweep did not finish");
  endfunction

  function automatic void seq_wait_status(int s, int lsb, int limit, string what, string note);
    seq_poll(s, lsb, 1'b1, 32'h7fff_ffff, limit, 16,
             $sformatf("%s not reported within %0d cycles", what, limit), note);
  endfunction

  // A quiesce step, and for steps above 0 its idle bit
  function automatic void seq_quiesce(int s, int step);
    seq_qsc(s, step);
    seq_idle(s);
    if (step != 0) begin
      seq_poll(s, quiesce_bit(step), 1'b1, 32'h7fff_ffff, 20000, 16,
               $sformatf("quiesce step %0d not reported within 20000 cycles", step), "", 1'b1);
      seq_q[s].push_back(seq_op(SEQ_QUIESCED, '0, '0, '0, ""));
    end
  endfunction

  // Timeout, escalation and interrupt settings from plusargs
  function automatic void seq_limits(int s);
    int          epoch;
    int          timeout;
    int          escalate;
    int          enable;
    logic [31:0] word;
    if ($value$plusargs("to_epoch=%d", epoch)) begin
      seq_write(s, REG_TO_EPOCH, 32'(epoch));
    end
    if ($value$plusargs("to_limit=%d", timeout) || $value$plusargs("esc_limit=%d", escalate)) begin
      if (!$value$plusargs("to_limit=%d", timeout)) timeout = 0;
      if (!$value$plusargs("esc_limit=%d", escalate)) escalate = 0;
      word                                   = '0;
      word[TO_LIMIT_TO_LSB+:TO_LIMIT_TO_W]   = TO_LIMIT_TO_W'(timeout);
      word[TO_LIMIT_ESC_LSB+:TO_LIMIT_ESC_W] = TO_LIMIT_ESC_W'(escalate);
      seq_write(s, REG_TO_LIMIT, word);
    end
    if ($value$plusargs("irq_en=%h", enable)) begin
      seq_write(s, REG_ERR_IRQ_EN, 32'(enable));
    end
    seq_idle(s);
  endfunction

  // The boot procedure of interface specification section 6.3
  function automatic void seq_boot(int s);
    seq_expect(s, REG_ID, ID_VALUE, "ID");
    seq_write(s, REG_CTRL, ctrl_word(s, 1'b0, 1'b0));
    seq_expect(s, REG_STATUS, 32'd1 << STATUS_TBL_WIN_LSB,
               "STATUS with the engine disabled (TBL_WIN set)", 32'd1 << STATUS_TBL_WIN_LSB);
    seq_load(s, IMG_BOOT, TBL_DEPTH);
    seq_verify(s, IMG_BOOT);
    seq_expect(s, REG_TBL_STAT, '0, "TBL_STAT after the load");
    seq_write(s, REG_CTRL, ctrl_word(s, 1'b1, 1'b1));
    seq_idle(s);
    seq_sweep(s);
  endfunction

  // Registers after a reset of every bridge, from the register map
  function automatic void seq_reset_registers(int s);
    seq_expect(s, REG_CTRL, '0, "CTRL after reset");
    seq_expect(s, REG_QSC, '0, "QSC after reset");
    seq_expect(s, REG_TBL_STAT, '0, "TBL_STAT after reset");
    seq_expect(s, REG_ERR_STAT, '0, "ERR_STAT after reset");
    seq_expect(s, REG_ERR_INFO, '0, "ERR_INFO after reset");
    seq_expect(s, REG_ERR_CNT, '0, "ERR_CNT after reset");
    seq_expect(s, REG_STATUS, '0, "STATUS after reset (EN and PEER_LOST clear)",
               (32'd1 << STATUS_EN_LSB) | (32'd1 << STATUS_PEER_LOST_LSB));
    seq_idle(s);
  endfunction

  // Boot with refused rows, and CTRL.EN and CTRL.TBL_VLD set regardless.
  // The refused entries must keep the power-up contents read before the
  // load. With refused_swept the load starts after the filter sweep.
  function automatic void seq_boot_refused(int s);
    logic [31:0] value;
    seq_expect(s, REG_ID, ID_VALUE, "ID");
    seq_write(s, REG_CTRL, ctrl_word(s, 1'b0, 1'b0));
    value                     = '0;
    value[ERR_IRQ_EN_TBL_LSB] = 1'b1;
    seq_write(s, REG_ERR_IRQ_EN, value);
    for (int row = 0; row < REFUSED_ROWS; row++) begin
      seq_entry_save(s, int'(REFUSED_INDEX[row]), row);
    end
    if (refused_swept) begin
      seq_idle(s);
      seq_sweep(s);
    end

    seq_load(s, IMG_REFUSED, TBL_DEPTH);
    seq_idle(s);
    seq_expect(s, REG_TBL_ADDR, '0, "TBL_ADDR after a whole load");
    seq_check_refused(s);
    for (int row = 0; row < REFUSED_ROWS; row++) begin
      seq_entry_at(s, int'(REFUSED_INDEX[row]), '0, "refused at load", row);
    end
    seq_verify(s, IMG_REFUSED);
    seq_idle(s);

    seq_write(s, REG_CTRL, ctrl_word(s, 1'b1, 1'b1));
    seq_expect(s, REG_CTRL, ctrl_word(s, 1'b1, 1'b1), "CTRL");
    seq_idle(s);
    seq_sweep(s);
    seq_check_refused(s);
  endfunction

  // The procedure of interface specification section 6.2 after a refused
  // boot load. CTRL is cleared first, because a clear of TBL_STAT with
  // CTRL.EN and CTRL.TBL_VLD set would start the engine on the refused load
  // and close the window.
  function automatic void seq_boot_correct(int s);
    seq_write(s, REG_CTRL, ctrl_word(s, 1'b0, 1'b0));
    seq_clear_refused(s);
    seq_load(s, IMG_BOOT, TBL_DEPTH);
    seq_verify(s, IMG_BOOT);
    seq_expect(s, REG_TBL_STAT, '0, "TBL_STAT after the corrected load");
    seq_expect(s, REG_ERR_STAT, '0, "ERR_STAT after the corrected load");
    seq_write(s, REG_CTRL, ctrl_word(s, 1'b1, 1'b1));
    seq_idle(s);
    seq_wait_status(s, STATUS_EN_LSB, 200, "engine running after the corrected load",
                    "running on the corrected table");
  endfunction

  // Step 3 of one bridge whose first load has refused rows. The previous
  // table is written again and TBL_STAT is cleared before the bridge
  // returns to step 2.
  function automatic void seq_step3_refused(int s);
    logic [31:0] value;
    seq_load(s, IMG_REFUSED, TBL_DEPTH);
    seq_idle(s);
    seq_expect(s, REG_TBL_ADDR, '0, "TBL_ADDR after a whole load");
    seq_check_refused(s);
    for (int row = 0; row < REFUSED_ROWS; row++) begin
      seq_entry_at(s, int'(REFUSED_INDEX[row]), table_image[REFUSED_INDEX[row]],
                   "refused at load");
    end
    seq_entry_at(s, int'(RELOAD_ERR_INDEX), reload_image[RELOAD_ERR_INDEX], "accepted at load");

    seq_load(s, IMG_BOOT, TBL_DEPTH);
    seq_verify(s, IMG_BOOT);
    seq_clear_refused(s);
    value                      = '0;
    value[STATUS_ALL_IDLE_LSB] = 1'b1;
    value[STATUS_TBL_WIN_LSB]  = 1'b1;
    value[STATUS_EN_LSB]       = 1'b1;
    seq_expect(s, REG_STATUS, value, "STATUS at the end of step 3 (idle, open, enabled)", value);
    seq_qsc(s, 2);
    seq_idle(s);
  endfunction

  // Step 3 of one bridge with the reload image. Nothing may run during the
  // load.
  function automatic void seq_step3_load(int s);
    logic [31:0] value;
    value = 32'd1 << STATUS_TBL_WIN_LSB;
    seq_expect(s, REG_STATUS, value, "STATUS at quiesce step 3 (TBL_WIN set)", value);
    seq_idle(s);
    seq_load(s, IMG_CHANGED, TBL_DEPTH);
    seq_verify(s, IMG_CHANGED);
    seq_idle(s);
    value[STATUS_ALL_IDLE_LSB] = 1'b1;
    seq_expect(s, REG_STATUS, value, "STATUS at the end of the load (TBL_WIN and ALL_IDLE set)",
               value);
    seq_qsc(s, 2);
    seq_idle(s);
  endfunction

  // ---------------------------------------------------------------------------
  // One job on every bridge at once
  // ---------------------------------------------------------------------------

  // The branches are spelled out in a plain fork and join. A fork with
  // join_none and wait fork would give each branch a process object, whose
  // creation draws on the random generator and shifts the stimulus of every
  // seed.
  typedef enum int {
    JOB_BOOT,
    JOB_LIMITS,
    JOB_QUIESCE
  } job_e;

  bit job_ok[BRIDGES];

  task automatic bridge_job(input job_e job, input int b, input int arg);
    case (job)
      JOB_BOOT:   boot(b, arg != 0);
      JOB_LIMITS: limits(b);
      default: begin
        apb_write(b, REG_QSC, 32'(arg));
        env.trc[b].quiesce(arg);
        apb_idle(b);
        wait_status(b, quiesce_bit(arg), 20000, $sformatf("quiesce step %0d", arg), job_ok[b]);
        if (job_ok[b]) begin
          env.trc[b].quiesce_idle();
        end
      end
    endcase
  endtask

  task automatic all_bridges(input job_e job, input int arg);
    fork
      bridge_job(job, 0, arg);
      bridge_job(job, 1, arg);
`ifdef RW_TB_S3
      bridge_job(job, 2, arg);
      bridge_job(job, 3, arg);
      bridge_job(job, 4, arg);
      bridge_job(job, 5, arg);
`endif
    join
  endtask

  task automatic limits_all();
    all_bridges(JOB_LIMITS, 0);
  endtask

  task automatic boot_all(input bit read_back);
    all_bridges(JOB_BOOT, int'(read_back));
  endtask

  // A bridge can still hold a link message when the models go quiet, such
  // as a writeback sent late, and its answer needs the peer's home. The
  // models therefore run on until every bridge reports idle in one pass,
  // each bridge waiting up to two link round trips and the longest holds.
  task automatic drain_settle();
    logic [31:0] word;
    bit          settled;
    bit          idle;
    bit          stuck;
    env_on  = 1'b1;
    settled = 1'b0;
    stuck   = 1'b0;
    for (int pass = 0; pass < 4 && !settled && !stuck; pass++) begin
      settled = 1'b1;
      for (int b = 0; b < BRIDGES; b++) begin
        apb_read(b, REG_STATUS, word);
        apb_idle(b);
        if (!word[STATUS_ALL_IDLE_LSB]) begin
          settled = 1'b0;
          wait_status(b, STATUS_ALL_IDLE_LSB, 4 * env.link_delay + 200 + env.hold_slack(),
                      "idle after the traffic drained", idle);
          stuck |= !idle;
        end
      end
    end
    env_on = 1'b0;
  endtask

  // After traffic has drained every tracker and slot must be back
  task automatic drain_check(input int s);
    logic [31:0] word;
    bit          idle;
    wait_status(s, STATUS_ALL_IDLE_LSB, 4 * env.link_delay + 200 + env.hold_slack(),
                "idle after the traffic drained", idle);
    if (!idle) begin
      apb_read(s, REG_STATUS, word);
      $display("s%0d STATUS %h after the traffic drained", s, word);
    end
    apb_read(s, REG_SLOT_USED, word);
    if (word[SLOT_USED_COUNT_LSB+:SLOT_USED_COUNT_W] != 0) begin
      env.ref_m.error($sformatf(
                      "s%0d %0d slots still in use after the traffic drained",
                      s,
                      word[SLOT_USED_COUNT_LSB+:SLOT_USED_COUNT_W]
                      ));
    end
    apb_read(s, REG_ERR_STAT, word);
    if (word != 0) begin
      end_error_check(s, word);
    end
    if (env.trace_on && env.trc[s].trk_in_use() != 0) begin
      env.ref_m.error($sformatf(
                      "s%0d trace shows %0d trackers never freed", s, env.trc[s].trk_in_use()));
    end
    if (env.trace_on && env.trc[s].slots_in_use() != 0) begin
      env.ref_m.error($sformatf(
                      "s%0d trace shows %0d slots never freed", s, env.trc[s].slots_in_use()));
    end
    apb_idle(s);
  endtask

  // ---------------------------------------------------------------------------
  // Register checks
  // ---------------------------------------------------------------------------

  task automatic wait_status(input int s, input int lsb, input int limit, input string what,
                             output bit seen);
    logic   [31:0] word;
    longint        start;
    seen  = 1'b0;
    start = cyc;
    while (!seen && cyc - start < longint'(limit) && !apb_dead[s]) begin
      apb_read(s, REG_STATUS, word);
      apb_idle(s);
      seen = word[lsb];
      if (!seen) begin
        repeat (16) @(negedge clk);
      end
    end
    if (!seen) begin
      env.ref_m.error($sformatf("s%0d %s not reported within %0d cycles", s, what, limit));
    end
  endtask

  // Error status after a test that provokes errors: the bits in must are
  // set, no bit outside must and may is set, the interrupt follows its
  // enables, and the log is cleared for the drain check
  task automatic error_check(input int s, input logic [2:0] must, input logic [2:0] may,
                             input bit info_vld, input logic [17:0] info, input bit relog = 1'b0);
    logic [31:0] stat;
    logic [31:0] enable;
    logic [31:0] word;
    apb_read(s, REG_ERR_STAT, stat);
    apb_read(s, REG_ERR_IRQ_EN, enable);
    $display("s%0d ERR_STAT %h", s, stat);
    if ((stat[2:0] & must) != must || (stat[2:0] & ~(must | may)) != 0) begin
      env.ref_m.error(
          $sformatf(
          "s%0d ERR_STAT %h, expected bits %b set and none outside %b", s, stat, must, must | may));
    end
    if (irq[s] !== ((stat[2:0] & enable[2:0]) != 0)) begin
      env.ref_m.error(
          $sformatf("s%0d interrupt %0b with ERR_STAT %h and enables %h", s, irq[s], stat, enable));
    end
    if (info_vld) begin
      apb_read(s, REG_ERR_INFO, word);
      $display("s%0d ERR_INFO %h", s, word);
      if (!stat[ERR_STAT_LOG_VLD_LSB] || word[17:0] != info) begin
        env.ref_m.error($sformatf(
                        "s%0d ERR_INFO %h (log valid %0b), expected type, code and index %h",
                        s,
                        word,
                        stat[ERR_STAT_LOG_VLD_LSB],
                        info
                        ));
      end
    end
    apb_write(s, REG_ERR_STAT, 32'h0000_0107);
    apb_read(s, REG_ERR_STAT, stat);
    apb_idle(s);

    // Under running traffic a row with an error code can log again between
    // the clear and the read. Its capture is compared once, by the drain
    // check at the end of the test.
    if (relog && stat == 32'h0000_0101) begin
      if (irq[s] !== enable[0]) begin
        env.ref_m.error(
            $sformatf(
            "s%0d interrupt %0b with ERR_STAT %h logged again after clearing", s, irq[s], stat));
      end
    end else if (stat != 0 || irq[s] !== 1'b0) begin
      env.ref_m.error($sformatf("s%0d ERR_STAT %h, interrupt %0b after clearing", s, stat, irq[s]));
    end
  endtask

  // After headers from a faulty peer the log holds the first record that
  // logged a protocol error, and ERR_CNT counts the later ones
  task automatic fault_log_check(input int s);
    logic [31:0] stat;
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    logic [31:0] count;
    logic [31:0] want;
    rw_trc_t     first;
    int          lost;
    apb_read(s, REG_ERR_STAT, stat);
    apb_read(s, REG_ERR_INFO, info);
    apb_read(s, REG_ERR_ADDR_LO, addr_lo);
    apb_read(s, REG_ERR_ADDR_HI, addr_hi);
    apb_read(s, REG_ERR_CNT, count);
    apb_idle(s);
    $display("s%0d after the faulty peer: ERR_STAT %h ERR_INFO %h ERR_ADDR %h_%h ERR_CNT %0d", s,
             stat, info, addr_hi[7:0], addr_lo, count);
    $display("s%0d records that logged an error: %0d", s, env.trc[s].err_records);
    if (env.trc[s].timeouts != 0) begin
      env.ref_m.error($sformatf("s%0d: a timeout in the test leaves the error log unchecked", s));
      return;
    end
    // Peer loss after the faulty headers is logged once, after them
    lost = env.link[s/2].down ? 1 : 0;
    if (env.trc[s].err_records == 0) begin
      if (stat[ERR_STAT_PROTO_LSB] || stat[ERR_STAT_LOG_VLD_LSB] != 1'(lost)) begin
        env.ref_m.error($sformatf("s%0d ERR_STAT %h with no record that logs an error", s, stat));
      end
      return;
    end
    first                                    = env.trc[s].err_first;
    want                                     = '0;
    want[ERR_INFO_TYPE_LSB+:ERR_INFO_TYPE_W] = ERR_INFO_TYPE_W'(1);
    want[ERR_INFO_CODE_LSB+:ERR_INFO_CODE_W] = first.bad_row ? 4'hF : first.tent.err;
    want[ERR_INFO_TIDX_LSB+:ERR_INFO_TIDX_W] = first.tidx;
    want[ERR_INFO_TRK_LSB+:ERR_INFO_TRK_W]   = ERR_INFO_TRK_W'(first.trk);
    if (!stat[ERR_STAT_PROTO_LSB] || !stat[ERR_STAT_LOG_VLD_LSB] || info != want ||
        {addr_hi[7:0], addr_lo} != first.addr ||
        count != 32'(env.trc[s].err_records - 1 + lost)) begin
      env.ref_m.error($sformatf(
                      "s%0d log %h %h %h_%h count %0d, expected ERR_INFO %h, line %h, count %0d",
                      s,
                      stat,
                      info,
                      addr_hi[7:0],
                      addr_lo,
                      count,
                      want,
                      first.addr,
                      env.trc[s].err_records - 1 + lost
                      ));
    end
  endtask

  // Error expectations from plusargs, per bridge (err_s<index>)
  task automatic error_checks();
    for (int s = 0; s < BRIDGES; s++) begin
      int must;
      int may;
      int info;
      int count;
      bit info_vld;
      if (!$value$plusargs($sformatf("err_s%0d=%%h", s), must)) must = 0;
      if (!$value$plusargs($sformatf("err_may_s%0d=%%h", s), may)) may = 0;
      info_vld = $value$plusargs($sformatf("err_info_s%0d=%%h", s), info);

      // Errors after the first, read before the log is cleared
      if ($value$plusargs($sformatf("err_cnt_s%0d=%%d", s), count)) begin
        logic [31:0] word;
        apb_read(s, REG_ERR_CNT, word);
        apb_idle(s);
        $display("s%0d ERR_CNT %0d", s, word);
        if (word != 32'(count)) begin
          env.ref_m.error($sformatf("s%0d ERR_CNT %0d, expected %0d", s, word, count));
        end
      end

      if (must != 0 || may != 0 || info_vld) begin
        error_check(s, 3'(must), 3'(may), info_vld, 18'(info));
      end
      if (must[ERR_STAT_PEER_LOST_LSB]) begin
        logic [31:0] word;
        apb_read(s, REG_STATUS, word);
        apb_idle(s);
        if (!word[STATUS_PEER_LOST_LSB] || !word[STATUS_ALL_IDLE_LSB]) begin
          env.ref_m.error($sformatf("s%0d STATUS %h, expected peer lost and all idle", s, word));
        end
      end
    end
  endtask

  // Timeout, escalation and interrupt settings, written after the boot
  task automatic limits(input int s);
    int          epoch;
    int          timeout;
    int          escalate;
    int          enable;
    logic [31:0] word;
    if ($value$plusargs("to_epoch=%d", epoch)) begin
      apb_write(s, REG_TO_EPOCH, 32'(epoch));
    end
    if ($value$plusargs("to_limit=%d", timeout) || $value$plusargs("esc_limit=%d", escalate)) begin
      if (!$value$plusargs("to_limit=%d", timeout)) timeout = 0;
      if (!$value$plusargs("esc_limit=%d", escalate)) escalate = 0;
      word                                   = '0;
      word[TO_LIMIT_TO_LSB+:TO_LIMIT_TO_W]   = TO_LIMIT_TO_W'(timeout);
      word[TO_LIMIT_ESC_LSB+:TO_LIMIT_ESC_W] = TO_LIMIT_ESC_W'(escalate);
      apb_write(s, REG_TO_LIMIT, word);
    end
    if ($value$plusargs("irq_en=%h", enable)) begin
      apb_write(s, REG_ERR_IRQ_EN, 32'(enable));
    end
    apb_idle(s);
  endtask

  // An APB read of ID in the first cycle after the reset of bridge s ends.
  // It is called at the rising edge where the reset is released.
  task automatic first_cycle_apb(input int s);
    logic [31:0] word;
    @(negedge clk);
    psel[s]    = 1'b1;
    penable[s] = 1'b0;
    pwrite[s]  = 1'b0;
    paddr[s]   = REG_ID;
    @(negedge clk);
    penable[s] = 1'b1;
    #(CLK_PERIOD / 2 - 1);
    word = prdata[s];
    if (!pready[s] || word != ID_VALUE) begin
      env.ref_m.error(
          $sformatf(
          "s%0d APB read in the first cycle after reset: ready %0d ID %h", s, pready[s], word));
    end
    @(negedge clk);
    psel[s]    = 1'b0;
    penable[s] = 1'b0;
  endtask

  // An APB read of ID whose PSEL and PENABLE were already high when the
  // reset of bridge s ended. The bridge did not see the setup cycle, so the
  // access takes one wait state. Called where the reset is released.
  task automatic held_cycle_apb(input int s);
    logic [31:0] word;
    bit          first;
    @(negedge clk);
    #(CLK_PERIOD / 2 - 1);
    first = pready[s];
    if (pready[s]) begin
      env.ref_m.error($sformatf("s%0d APB: PREADY in the first cycle after reset without setup", s
                      ));
    end
    @(negedge clk);
    #(CLK_PERIOD / 2 - 1);
    word = prdata[s];
    $display("[%0d] s%0d APB read held through reset: PREADY %0b then %0b, ID %h", cyc, s, first,
             pready[s], word);
    if (!pready[s] || word != ID_VALUE) begin
      env.ref_m.error($sformatf(
                      "s%0d APB read held through reset: ready %0d ID %h after one wait state",
                      s,
                      pready[s],
                      word
                      ));
    end
    @(negedge clk);
    psel[s]    = 1'b0;
    penable[s] = 1'b0;
  endtask

  // Register values after a reset, from the register map of the interface
  // specification. The table RAM keeps the entries loaded before the reset.
  task automatic reset_values(input int s);
    logic [11:0] addr[12] = '{
        REG_ID,
        REG_VERSION,
        REG_CTRL,
        REG_QSC,
        REG_SLOT_USED,
        REG_TO_EPOCH,
        REG_TO_LIMIT,
        REG_TBL_ADDR,
        REG_ERR_STAT,
        REG_ERR_IRQ_EN,
        REG_ERR_INFO,
        REG_ERR_CNT
    };
    logic [31:0] value[12] = '{
        32'h5243_4342,
        REDUCED ? 32'h0001_0100 : 32'h0000_0100,
        32'h0,
        32'h0,
        32'h0,
        32'h0000_1000,
        32'h0000_020F,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0
    };
    logic [31:0] word;
    logic [31:0] high;
    foreach (addr[index]) begin
      apb_read(s, addr[index], word);
      if (word != value[index]) begin
        env.ref_m.error(
            $sformatf(
            "s%0d register %h reads %h after reset, expected %h", s, addr[index], word, value[index]
            ));
      end
    end
    apb_read(s, REG_ERR_ADDR_LO, word);
    apb_read(s, REG_ERR_ADDR_HI, high);
    if (word != 0 || high != 0) begin
      env.ref_m.error($sformatf("s%0d error address %h %h after reset", s, high, word));
    end
    apb_read(s, REG_STATUS, word);
    if (word[STATUS_EN_LSB] || word[STATUS_PEER_LOST_LSB]) begin
      env.ref_m.error($sformatf(
                      "s%0d STATUS %h after reset, expected engine off, no peer loss", s, word));
    end
    for (int index = 0; index < TBL_DEPTH; index += 97) begin
      apb_write(s, REG_TBL_ADDR, 32'(index));
      apb_read(s, REG_TBL_DATA_LO, word);
      apb_read(s, REG_TBL_DATA_HI, high);
      if ({high, word} != table_image[index]) begin
        env.ref_m.error($sformatf(
                        "s%0d table entry %0d reads %h after reset, loaded %h",
                        s,
                        index,
                        {
                          high, word
                        },
                        table_image[index]
                        ));
      end
    end
    apb_write(s, REG_TBL_ADDR, '0);
    apb_idle(s);
  endtask

  // Nothing offered during the reset may have been taken
  task automatic probe_check(input int s);
    $display("s%0d transitions for transfers offered during its reset: %0d", s,
             env.trc[s].probe_records);
    if (env.trc[s].probe_records != 0) begin
      env.ref_m.error($sformatf(
                      "s%0d retired %0d transitions for transfers offered during its reset",
                      s,
                      env.trc[s].probe_records
                      ));
    end
  endtask

  task automatic wait_finished(input string what);
    while (!env.finished && cyc < max_cycles && !env.failed_stall) begin
      @(posedge clk);
    end
    if (!env.finished) begin
      env.ref_m.error($sformatf("watchdog: %s not finished at cycle %0d", what, cyc));
      env.ref_m.dump_open(8);
      env.dump_ports();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Table reload under traffic
  // ---------------------------------------------------------------------------

  function automatic int quiesce_bit(int step);
    case (step)
      1:       return STATUS_OTRK_IDLE_LSB;
      2:       return STATUS_ITRK_REQ_IDLE_LSB;
      default: return STATUS_ALL_IDLE_LSB;
    endcase
  endfunction

  // With the error change loaded every later transition on the changed row
  // logs it again, so a protocol error of that row alone is expected at the
  // end of the test
  bit reload_logs = 1'b0;

  // With reload_refused the first load at step 3 has refused rows, and the
  // previous table is written again in its place
  bit reload_refused;

  task automatic end_error_check(input int s, input logic [31:0] stat);
    logic [31:0] info;
    logic [31:0] expected;
    expected                       = '0;
    expected[ERR_STAT_PROTO_LSB]   = 1'b1;
    expected[ERR_STAT_LOG_VLD_LSB] = 1'b1;
    apb_read(s, REG_ERR_INFO, info);
    if (!reload_logs) begin
      env.ref_m.error($sformatf("s%0d error status %h after the test", s, stat));
    end else if (stat != expected || info[17:0] != {RELOAD_ERR_INDEX, RELOAD_ERR_CODE, 4'd1}) begin
      env.ref_m.error($sformatf(
                      "s%0d ERR_STAT %h ERR_INFO %h after the test, expected the changed row only",
                      s,
                      stat,
                      info
                      ));
    end
  endtask

  // A line of the stream region homed in the given socket, one per bridge
  function automatic rw_addr_t reload_line(int b, int home);
    rw_addr_t addr;
    int       offset;
    addr   = STREAM_BASE + 40'd11 + rw_addr_t'(3 * b);
    offset = (home - home_of(addr) + SOCKETS) % SOCKETS;
    return addr + rw_addr_t'(offset);
  endfunction

  // One read of a free line through each bridge runs the changed row: on
  // its home-proxy side for the error change, on its agent-proxy side for
  // the shared change. Without the change loaded the row must log nothing.
  task automatic changed_row_reads(input bit shared_change, input bit loaded);
    int       uid   [BRIDGES];
    int       reader[BRIDGES];
    rw_addr_t line  [BRIDGES];
    bit       open;
    bit       logged;
    longint   start;

    for (int b = 0; b < BRIDGES; b++) begin
      reader[b] = shared_change ? bridge_peer(b) : bridge_sock(b);
      line[b]   = reload_line(b, shared_change ? bridge_sock(b) : bridge_peer(b));
      uid[b]    = env.push(reader[b], 0, AOP_RDS, line[b]);
    end
    start = cyc;
    open  = 1'b1;
    while (open && cyc - start < 20000) begin
      @(posedge clk);
      open = 1'b0;
      for (int b = 0; b < BRIDGES; b++) begin
        open |= !env.ref_m.closed_at.exists(uid[b]);
      end
    end
    logged = loaded && !shared_change;
    for (int b = 0; b < BRIDGES; b++) begin
      if (!env.ref_m.closed_at.exists(uid[b])) begin
        env.ref_m.error($sformatf("s%0d read after the reload did not complete", b));
      end else if (loaded && shared_change &&
                   env.sock[reader[b]].agents[0].state(line[b]) != CST_S) begin
        env.ref_m.error($sformatf(
                        "s%0d line %h granted %s after the reload, expected S",
                        b,
                        line[b],
                        cst_name(
                            env.sock[reader[b]].agents[0].state(line[b])
                        )
                        ));
      end
      error_check(b, {2'b00, logged}, 3'b000, logged,
                  logged ? {RELOAD_ERR_INDEX, RELOAD_ERR_CODE, 4'd1} : '0, logged);
    end
  endtask

  // Steps 1 and 2 on every bridge, each step reported by all before the next
  task automatic quiesce_steps(output bit all_seen);
    all_seen = 1'b1;
    for (int step = 1; step <= 2 && all_seen; step++) begin
      $display("[%0d] quiesce step %0d", cyc, step);
      for (int b = 0; b < BRIDGES; b++) begin
        seq_quiesce(b, step);
      end
      seq_go();
      all_seen = seq_all_ok();
    end
  endtask

  // Every bridge reaches steps 1 and 2 before any is taken further, and step
  // 3 is taken by one bridge at a time. With refused the first load at step
  // 3 has refused rows, and the previous table is written again. Step 3 must
  // then end before the earliest timeout of a snoop that waits on the
  // bridge, which comes no earlier than (TO_LIMIT.TO - 1) ticks after the
  // last transition of its tracker.
  task automatic reload_sequence(input bit shared_change, input bit refused);
    bit     seen;
    longint limit;
    longint start;
    longint took;

    make_reload_image(shared_change);
    if (refused) begin
      make_refused_image(IMG_CHANGED);
    end
    for (int b = 0; b < BRIDGES; b++) begin
      seq_expect(b, REG_ERR_STAT, '0, "ERR_STAT before the reload");
      seq_idle(b);
      seq_go();
    end
    limit = 0;
    if (refused) begin
      seq_save(0, REG_TO_EPOCH, 0);
      seq_save(0, REG_TO_LIMIT, 1);
      seq_idle(0);
      seq_go();
      limit = (longint'(seq_saved[0][1][TO_LIMIT_TO_LSB+:TO_LIMIT_TO_W]) - 1) *
          longint'(seq_saved[0][0][TO_EPOCH_CYCLES_LSB+:TO_EPOCH_CYCLES_W]);
    end

    quiesce_steps(seen);
    for (int b = 0; b < BRIDGES && seen; b++) begin
      $display("[%0d] s%0d quiesce step 3", cyc, b);
      start = cyc;
      seq_quiesce(b, 3);
      if (refused) begin
        seq_step3_refused(b);
      end else begin
        seq_step3_load(b);
      end
      seq_go();
      seen = seq_ok[b];
      took = cyc - start;
      if (refused && seen) begin
        $display("[%0d] s%0d left step 3 after %0d cycles, limit %0d", cyc, b, took, limit);
        if (took >= limit) begin
          env.ref_m.error($sformatf("s%0d step 3 took %0d cycles, limit %0d", b, took, limit));
        end
      end
    end
    if (!seen) begin
      return;
    end
    for (int b = 0; b < BRIDGES; b++) begin
      seq_quiesce(b, 0);
      seq_go();
    end
    $display("[%0d] quiesce released", cyc);

    changed_row_reads(shared_change, !refused);
    reload_logs = !shared_change && !refused;
  endtask

  // Quiesce steps of a case run in file order, each once its time on the
  // case timeline has come. A step above 0 waits for its idle bit before
  // the next entry, as software does.
  task automatic quiesce_timeline();
    foreach (env.cs.quiesces[index]) begin
      rw_tb_case::quiesce_t entry;
      entry = env.cs.quiesces[index];
      while (!env.timeline_at(
          entry.at
      ) && !env.failed_stall && cyc < max_cycles) begin
        @(posedge clk);
      end
      $display("[%0d] s%0d quiesce step %0d", cyc, entry.bridge, entry.step);
      if (entry.step == 0) begin
        apb_write(entry.bridge, REG_QSC, '0);
        env.trc[entry.bridge].quiesce(0);
        apb_idle(entry.bridge);
      end else begin
        bridge_job(JOB_QUIESCE, entry.bridge, entry.step);
      end
    end
    env.hold_finish = 1'b0;
  endtask

  task automatic reload_test();
    int    reload_at;
    string reload_change;
    if (!$value$plusargs("reload_at=%d", reload_at)) reload_at = 2000;
    if (!$value$plusargs("reload_change=%s", reload_change)) reload_change = "error";
    env.hold_finish = 1'b1;
    fork
      run_traffic();
      begin
        repeat (reload_at) @(posedge clk);
        reload_sequence(reload_change == "shared", reload_refused);
        env.hold_finish = 1'b0;
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Reset of one bridge alone
  // ---------------------------------------------------------------------------

  // First access after a reset of bridge k alone, its reset values, and the
  // engine enabled again on the table that survived the reset, with the
  // peer-absent window open. The homes start resolving the bridge's lines
  // only after this (interface specification, section 8).
  task automatic rejoin(input int k);
    bit seen;
    if (held_apb) begin
      held_cycle_apb(k);
    end else begin
      first_cycle_apb(k);
    end
    probe_bridge = -1;
    reset_values(k);
    apb_write(k, REG_CTRL, ctrl_word(k, 1'b1, 1'b1, 1'b1));
    apb_idle(k);
    ctrl_check(k, ctrl_word(k, 1'b1, 1'b1, 1'b1), "after the enable");
    wait_status(k, STATUS_EN_LSB, 2000, "engine enable without a reload", seen);
    if (seen) begin
      $display("[%0d] s%0d running again on the table loaded before its reset", cyc, k);
    end
  endtask

  // Bridge k is reset alone in mid-traffic. Its partner sees peer loss and
  // must complete every transaction of its own socket. Bridge k comes back
  // with its old table, then bridge p is reset alone, which brings the link
  // up again, and traffic resumes with fresh models.
  task automatic reset_alone_test(input int k);
    int                        p;
    int                        uid;
    int                        more;
    bit                        seen;
    logic               [31:0] word;
    rw_tb_socket               old;
    rw_tb_link::entry_t        first;

    p = 1 - k;
    if (!$value$plusargs("more=%d", more)) more = 400;
    @(posedge clk);
    env.start(cyc);
    env_on = 1'b1;
    repeat (reset_at) @(posedge clk);

    $display("[%0d] reset of bridge %0d alone", cyc, k);
    env.cut_socket(k);
    env.extend(more);
    env.hold_finish = 1'b1;
    link_cut        = 1'b1;
    rst_want[k]     = 1'b1;
    probe_bridge    = k;
    psel[k]         = held_apb;
    penable[k]      = held_apb;
    pwrite[k]       = 1'b0;
    paddr[k]        = REG_ID;
    repeat (RESET_CYCLES) @(posedge clk);
    env.revive_socket(k);
    env.trc[k].probe_vld = 1'b1;
    env.trc[k].probe     = PROBE_BASE;
    rst_want[k]          = 1'b0;
    rejoin(k);

    // A local snoop that misses the empty filter is answered at once
    env.sock[k].home.snoop_all = 1'b1;
    uid                        = env.push(k, 1, AOP_STORE, RAND_BASE + 40'd64 + 40'(k));
    env.hold_finish            = 1'b0;
    wait_finished("partner traffic after peer loss");
    probe_check(k);
    env.check_case_deadline();
    env.cs.check_trace(env.trc, env.trace_on);
    if (!env.ref_m.closed_at.exists(uid)) begin
      env.ref_m.error($sformatf("s%0d local snoop after the reset was not answered", k));
    end
    for (int ch = 0; ch < N_CH; ch++) begin
      longint held;
      held = env.sock[k].bridge_crd_total[0][ch] - env.sock[k].bridge_sent_total[0][ch];
      if (held != longint'(FAB_RX_CRD[ch])) begin
        env.ref_m.error($sformatf(
                        "s%0d holds %0d credits on channel %0d after its reset, expected %0d",
                        k,
                        held,
                        ch,
                        FAB_RX_CRD[ch]
                        ));
      end
    end

    // Partner in peer-lost mode, with every transaction completed. A
    // transaction of the partner can still wait for a fabric credit that a
    // hold keeps back, so the idle bit is then polled for.
    apb_read(p, REG_STATUS, word);
    apb_idle(p);
    if (!word[STATUS_ALL_IDLE_LSB]) begin
      wait_status(p, STATUS_ALL_IDLE_LSB, 4000, "all idle after peer loss", seen);
      if (seen) begin
        apb_read(p, REG_STATUS, word);
        apb_idle(p);
      end
    end
    $display("s%0d STATUS %h after peer loss", p, word);
    if (!word[STATUS_PEER_LOST_LSB] || !word[STATUS_ALL_IDLE_LSB]) begin
      env.ref_m.error($sformatf("s%0d STATUS %h, expected peer lost and all idle", p, word));
    end
    apb_read(k, REG_STATUS, word);
    apb_idle(k);
    if (word[STATUS_PEER_LOST_LSB]) begin
      env.ref_m.error($sformatf("s%0d reports peer loss after its own reset (STATUS %h)", k, word));
    end
    error_check(p, 3'b100, 3'b000, 1'b1, 18'h00003);
    $display("s%0d peer loss: %0d flits discarded by the link", p, env.link[0].discarded);

    // Reset of bridge p alone, after which the link is up at both ends
    $display("[%0d] reset of bridge %0d alone", cyc, p);
    env_on       = 1'b0;
    rst_want[p]  = 1'b1;
    link_cut     = 1'b0;
    probe_bridge = p;
    psel[p]      = 1'b0;
    penable[p]   = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    old = env.sock[k];
    env.build();
    env.sock[k].adopt_credits(old);
    env.trc[p].probe_vld = 1'b1;
    env.trc[p].probe     = PROBE_BASE;
    env.start(cyc + 1);
    void'(env.push(p, 0, AOP_RDS, STREAM_BASE + 40'd6 + 40'(k)));
    void'(env.push(k, 0, AOP_RDS, STREAM_BASE + 40'd8 + 40'(p)));
    first         = '{default: '0};
    first.due     = cyc + 1;
    first.hdr_vld = 1'b1;
    env.link[0].pipe[k].push_back(first);
    env.link[0].pipe[p].push_back(first);
    env.extend(more);
    env_on = 1'b1;
    partner_return(p);
    wait_finished("traffic after both resets");
    probe_check(p);
    window_closed(k);
    window_closed(p);
    env_on = 1'b0;
  endtask

  // The partner leaves its reset alone and boots with the peer-absent
  // window open, as bridge k did
  task automatic partner_return(input int p);
    rst_want[p] = 1'b0;
    first_cycle_apb(p);
    probe_bridge = -1;
    reset_values(p);
    boot(p, 1'b0, 1'b1);
    limits(p);
  endtask

  // Once the link has been up, CTRL.PEER_ABSENT reads clear
  task automatic window_closed(input int b);
    logic [31:0] word;
    apb_read(b, REG_CTRL, word);
    apb_idle(b);
    if (word[CTRL_PEER_ABSENT_LSB] || !link_seen[b]) begin
      env.ref_m.error(
          $sformatf(
          "s%0d CTRL %h with the link seen %0b, expected PEER_ABSENT clear", b, word, link_seen[b]
          ));
    end
  endtask

  // Bridge k is reset alone in mid-traffic, on three sockets while the links
  // of both its sockets to the third socket keep working, or on two sockets
  // with both sockets kept (+socket_kept). The socket model settles every
  // transaction that the bridge held at its reset, and holds its socket's
  // requests for the lost link until the link is up again. The partner is
  // reset alone later. Before the link comes up, both homes resolve the
  // lines that they show the two bridges holding, and both sockets drop
  // their copies of lines homed across the link (interface specification,
  // section 8). Both reset times are on the timeline of the case or the
  // random run.
  function automatic void reset_port(int b);
    rw_tb_socket fabric;
    fabric = env.sock[bridge_sock(b)];
    fabric.reset_port(fabric.port_of(bridge_node(b)));
  endfunction

  function automatic void restart_port(int b, bit wait_link);
    rw_tb_socket fabric;
    fabric = env.sock[bridge_sock(b)];
    fabric.restart_port(fabric.port_of(bridge_node(b)), wait_link);
  endfunction

  function automatic void link_up(int b);
    rw_tb_socket fabric;
    fabric = env.sock[bridge_sock(b)];
    fabric.link_up(fabric.port_of(bridge_node(b)), env.sock[bridge_peer(b)]);
  endfunction

  // Software waits for the filter sweep after enabling the engine
  task automatic wait_swept(input int b);
    logic   [31:0] word;
    longint        start;
    start = cyc;
    word  = '1;
    while (word[STATUS_SF_INIT_BUSY_LSB] && cyc - start < 20000 && !apb_dead[b]) begin
      apb_read(b, REG_STATUS, word);
      apb_idle(b);
    end
    if (word[STATUS_SF_INIT_BUSY_LSB]) begin
      env.ref_m.error($sformatf("s%0d filter sweep did not finish after its reset", b));
    end else begin
      $display("[%0d] s%0d filter swept after its reset, timeline %0d", cyc, b, cyc - env.t0);
    end
  endtask

  // Rule 2 of the reset duties: every line that a home shows bridge b
  // holding is snooped, and the link waits until every such snoop is
  // answered
  task automatic resolve_lines(input int k, input int p);
    rw_tb_home homes [2];
    int        count [2];
    longint    start;
    homes[0] = env.sock[bridge_sock(k)].home;
    homes[1] = env.sock[bridge_sock(p)].home;
    count[0] = homes[0].resolve(bridge_node(k));
    count[1] = homes[1].resolve(bridge_node(p));
    $display("[%0d] lines to resolve before the link is up: %0d by s%0d, %0d by s%0d", cyc,
             count[0], k, count[1], p);
    start = cyc;
    while (!(homes[0].resolved(
        bridge_node(k)
    ) && homes[1].resolved(
        bridge_node(p)
    )) && cyc - start < 20000) begin
      @(posedge clk);
    end
    if (!homes[0].resolved(bridge_node(k)) || !homes[1].resolved(bridge_node(p))) begin
      env.ref_m.error($sformatf(
                      "lines of bridges %0d and %0d not resolved before the link is up", k, p));
    end
  endtask

  task automatic first_event_check(input int b);
    string    name;
    rw_addr_t addr;
    if (!$value$plusargs("first_line=%s", name)) begin
      return;
    end
    if (!rw_tb_case::line_addr(name, addr)) begin
      env.ref_m.error($sformatf("+first_line=%s names no line", name));
    end else if (!env.trace_on || first_watch[b]) begin
      env.ref_m.error($sformatf("s%0d admitted no event after its reset", b));
    end else if (first_record[b].addr != addr) begin
      env.ref_m.error($sformatf(
                      "s%0d first event after its reset on line %h, expected %s (%h)",
                      b,
                      first_record[b].addr,
                      name,
                      addr
                      ));
    end else begin
      $display("s%0d first event after its reset on %s, table index %h", b, name,
               first_record[b].tidx);
    end
  endtask

  function automatic void renew_trace(int b);
    env.trc[b]           = new(env.ref_m, b);
    env.trc[b].print     = env.trace_print;
    env.trc[b].probe_vld = 1'b1;
    env.trc[b].probe     = PROBE_BASE;
  endfunction

  task automatic reset_alone_s3_test(input int k);
    int                        p;
    int                        lost;
    int                        port;
    int                        reset2_at;
    int                        reset_len;
    bit                        seen;
    logic               [31:0] word;
    rw_tb_socket               fabric;
    rw_tb_link::entry_t        first;

    p    = k ^ 1;
    lost = k / 2;
    if (!$value$plusargs("reset2_at=%d", reset2_at)) reset2_at = reset_at + 2000;
    if (!$value$plusargs("reset_len=%d", reset_len)) reset_len = RESET_CYCLES;
    @(posedge clk);
    env.start(cyc);
    env_on          = 1'b1;
    env.hold_finish = 1'b1;
    while (!env.timeline_at(
        longint'(reset_at)
    )) begin
      @(posedge clk);
    end
    env.cut_bridge = k;
    for (int waited = 0; env.cut_vld && !rst_want[k] && waited < 4000; waited++) begin
      @(posedge clk);
    end

    // Reset of bridge k, seen by its partner as peer loss
    $display("[%0d] reset of bridge %0d alone for %0d cycles", cyc, k, reset_len);
    env.lose_link_alone(k);
    reset_port(k);
    rst_want[k]  = 1'b1;
    probe_bridge = k;
    psel[k]      = held_apb;
    penable[k]   = held_apb;
    pwrite[k]    = 1'b0;
    paddr[k]     = REG_ID;
    repeat (reset_len) @(posedge clk);
    restart_port(k, 1'b1);
    renew_trace(k);
    first_watch[k] = 1'b1;
    rst_want[k]    = 1'b0;
    rejoin(k);
    wait_swept(k);

    // Partner in peer-lost mode with nothing left open, and bridge k back
    // with its initial credits on the quiet port
    while (!env.timeline_at(
        longint'(reset2_at)
    )) begin
      @(posedge clk);
    end
    probe_check(k);

    // Requests of the partner's socket keep arriving and are completed with
    // errors, so its idle bit is polled for
    wait_status(p, STATUS_ALL_IDLE_LSB, 4000, "all idle after peer loss", seen);
    apb_read(p, REG_STATUS, word);
    apb_idle(p);
    $display("s%0d STATUS %h after peer loss", p, word);
    if (!word[STATUS_PEER_LOST_LSB] || !seen) begin
      env.ref_m.error($sformatf("s%0d STATUS %h, expected peer lost and all idle", p, word));
    end
    apb_read(k, REG_STATUS, word);
    apb_idle(k);
    if (word[STATUS_PEER_LOST_LSB]) begin
      env.ref_m.error($sformatf("s%0d reports peer loss after its own reset (STATUS %h)", k, word));
    end
    error_check(p, 3'b100, 3'b000, 1'b1, 18'h00003);
    fabric = env.sock[bridge_sock(k)];
    port   = fabric.port_of(bridge_node(k));

    // Under random traffic a snoop taken by bridge k holds its credit for a
    // few cycles, so the credits are read once every one is back
    for (int waited = 0; waited < 1000; waited++) begin
      bit back;
      back = 1'b1;
      for (int ch = 0; ch < N_CH; ch++) begin
        back &= fabric.bridge_crd_total[port][ch] - fabric.bridge_sent_total[port][ch] ==
            longint'(FAB_RX_CRD[ch]);
      end
      if (back) begin
        break;
      end
      @(posedge clk);
    end
    for (int ch = 0; ch < N_CH; ch++) begin
      longint held;
      held = fabric.bridge_crd_total[port][ch] - fabric.bridge_sent_total[port][ch];
      if (held != longint'(FAB_RX_CRD[ch])) begin
        env.ref_m.error($sformatf(
                        "s%0d holds %0d credits on channel %0d after its reset, expected %0d",
                        k,
                        held,
                        ch,
                        FAB_RX_CRD[ch]
                        ));
      end
    end

    // Reset of the partner alone. Its socket's requests for the link wait
    // until the link is up, which comes after the partner has booted and
    // both homes have resolved their lines. The first cycle of the link
    // carries a flit in each direction.
    $display("[%0d] reset of bridge %0d alone for %0d cycles", cyc, p, reset_len);
    reset_port(p);
    rst_want[p]  = 1'b1;
    probe_bridge = p;
    psel[p]      = 1'b0;
    penable[p]   = 1'b0;
    repeat (reset_len) @(posedge clk);
    restart_port(p, 1'b1);
    renew_trace(p);
    partner_return(p);
    resolve_lines(k, p);

    env.link[lost] = new(env.ref_m);
    env.apply_knobs();
    link_up(k);
    link_up(p);
    first         = '{default: '0};
    first.due     = cyc + 1;
    first.hdr_vld = 1'b1;
    env.link[lost].pipe[0].push_back(first);
    env.link[lost].pipe[1].push_back(first);
    $display("[%0d] link %0d up, timeline %0d", cyc, lost, cyc - env.t0);
    env.hold_finish = 1'b0;
    wait_finished("traffic after both resets");
    probe_check(p);
    window_closed(k);
    window_closed(p);
    first_event_check(k);
    env.check_cut();
    env.check_case_deadline();
    env.cs.check_trace(env.trc, env.trace_on);
    env_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Software table procedures
  // ---------------------------------------------------------------------------

  // Cycles for which a request must stay unanswered while a refusal stops
  // the engine, counted from the end of the filter sweep
  localparam int STOPPED_CYCLES = 4000;

  // Requests through every bridge while the refusal stops the engines. No
  // event may be admitted: every request stays open and no transition
  // retires. The table is then corrected and the traffic must complete.
  task automatic refused_boot_test();
    int uid[BRIDGES];
    make_refused_image(IMG_BOOT);
    for (int b = 0; b < BRIDGES; b++) begin
      seq_boot_refused(b);
      seq_limits(b);
    end
    seq_go();

    @(posedge clk);
    env.start(cyc);
    env.hold_finish = 1'b1;
    env_on          = 1'b1;
    for (int b = 0; b < BRIDGES; b++) begin
      uid[b] = env.push(bridge_sock(b), 0, AOP_RDS, reload_line(b, bridge_peer(b)));
    end
    repeat (STOPPED_CYCLES) @(posedge clk);
    for (int b = 0; b < BRIDGES; b++) begin
      $display("[%0d] s%0d engine stopped: %0d transitions retired, read answered %0b", cyc, b,
               env.trc[b].records, env.ref_m.closed_at.exists(uid[b]));
      if (env.ref_m.closed_at.exists(uid[b])) begin
        env.ref_m.error($sformatf("s%0d read answered while a refused row stops the engine", b));
      end
      if (env.trc[b].records != 0) begin
        env.ref_m.error($sformatf("s%0d retired %0d transitions with the engine stopped", b,
                                  env.trc[b].records));
      end
    end
    for (int b = 0; b < BRIDGES; b++) begin
      seq_boot_correct(b);
    end
    seq_go();

    env.hold_finish = 1'b0;
    wait_finished("traffic after the corrected load");
    env_on = 1'b0;
  endtask

  // Reset of every bridge while bridge 0 is half way through a load at step
  // 3 with a refused row behind it (reset_table=half), or after a complete
  // reload under traffic (reset_table=kept). After the first every bridge
  // loads the whole table again. After the second every bridge is enabled
  // on the table that it kept, and the changed row must run.
  task automatic reset_table_test(input bit kept);
    int reload_at;
    bit seen;
    if (!$value$plusargs("reload_at=%d", reload_at)) reload_at = 2000;
    @(posedge clk);
    env.start(cyc);
    env.hold_finish = 1'b1;
    env_on          = 1'b1;
    repeat (reload_at) @(posedge clk);

    if (kept) begin
      reload_sequence(1'b1, 1'b0);
      repeat (reset_at) @(posedge clk);
    end else begin
      make_reload_image(1'b0);
      make_refused_image(IMG_CHANGED);
      quiesce_steps(seen);
      if (!seen) begin
        return;
      end
      $display("[%0d] s0 quiesce step 3", cyc);
      seq_quiesce(0, 3);
      seq_load(0, IMG_REFUSED, TBL_DEPTH / 2);
      seq_idle(0);
      seq_expect(0, REG_TBL_STAT, 32'd1 << TBL_STAT_REFUSED_LSB,
                 "TBL_STAT half way through the load (REFUSED set)",
                 32'd1 << TBL_STAT_REFUSED_LSB);
      seq_idle(0);
      seq_go();
    end
    if (env.ref_m.errors != 0) begin
      return;
    end

    $display("[%0d] reset of every bridge %s", cyc, kept ? "after a complete reload" :
                                                        "half way through a load");
    reset_all();
    env.hold_finish = 1'b1;
    for (int b = 0; b < BRIDGES; b++) begin
      seq_reset_registers(b);
    end
    if (kept) begin
      for (int b = 0; b < BRIDGES; b++) begin
        seq_verify(b, IMG_CHANGED);
        seq_idle(b);
        seq_write(b, REG_CTRL, ctrl_word(b, 1'b1, 1'b1));
        seq_idle(b);
        seq_sweep(b);
        seq_wait_status(b, STATUS_EN_LSB, 200, "engine running on the table kept through reset",
                        "running on the table loaded before the reset");
        seq_limits(b);
      end
      seq_go();
      changed_row_reads(1'b1, 1'b1);
    end else begin
      seq_entry_at(0, int'(RELOAD_ERR_INDEX), reload_image[RELOAD_ERR_INDEX],
                   "written before the reset");
      seq_entry_at(0, int'(REFUSED_INDEX[0]), table_image[REFUSED_INDEX[0]],
                   "refused before the reset");
      seq_idle(0);
      for (int b = 0; b < BRIDGES; b++) begin
        seq_boot(b);
        seq_limits(b);
      end
      seq_go();
    end
    env.hold_finish = 1'b0;
    wait_finished("traffic after the reset");
    env_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  string  test;
  string  case_path;
  bit     held_apb;
  int     no_boot;
  longint max_cycles;
  int     reset_at;

  task automatic run_traffic();
    @(posedge clk);
    env.start(cyc);
    env_on = 1'b1;
    while (!env.finished && cyc < max_cycles && !env.failed_stall) begin
      @(posedge clk);
    end
    if (!env.finished) begin
      env.ref_m.error($sformatf("watchdog: test not finished at cycle %0d", cyc));
      env.ref_m.dump_open(8);
      env.dump_ports();
    end
    env_on = 1'b0;
  endtask

  // Reset of every bridge at once. The APB access and the first link flit
  // fall in the first cycle after reset ends, and fabric requests wait only
  // for the first credits.
  task automatic reset_all();
    logic               [31:0] word;
    rw_tb_link::entry_t        first;

    env_on   = 1'b0;
    rst_want = '{default: 1'b1};
    for (int b = 0; b < BRIDGES; b++) begin
      psel[b]    = 1'b0;
      penable[b] = 1'b0;
    end
    repeat (RESET_CYCLES) @(posedge clk);

    env.build();
    env.start(cyc + 1);
    for (int s = 0; s < SOCKETS; s++) begin
      env.sock[s].agents[0].push_op(env.ref_m.op_open(s, 0, AOP_RDS, STREAM_BASE + 7), AOP_RDS,
                                    STREAM_BASE + 7);
      env.issued++;
    end
    first         = '{default: '0};
    first.due     = cyc + 1;
    first.hdr_vld = 1'b1;
    for (int k = 0; k < LINKS; k++) begin
      env.link[k].pipe[0].push_back(first);
      env.link[k].pipe[1].push_back(first);
    end
    env_on   = 1'b1;
    rst_want = '{default: 1'b0};

    @(negedge clk);
    psel[0]    = 1'b1;
    penable[0] = 1'b0;
    pwrite[0]  = 1'b0;
    paddr[0]   = REG_ID;
    @(negedge clk);
    penable[0] = 1'b1;
    #(CLK_PERIOD / 2 - 1);
    word = prdata[0];
    if (!pready[0] || word != ID_VALUE) begin
      env.ref_m.error($sformatf(
                      "APB read in the first cycle after reset: ready %0d ID %h", pready[0], word));
    end
    @(negedge clk);
    psel[0]    = 1'b0;
    penable[0] = 1'b0;
  endtask

  // Reset in mid-traffic, after which every bridge is booted again
  task automatic reset_test();
    @(posedge clk);
    env.start(cyc);
    env_on = 1'b1;
    repeat (reset_at) @(posedge clk);
    reset_all();
    boot_all(1'b0);

    // Limits given as plusargs are written again, as the reset cleared them
    limits_all();
    while (!env.finished && cyc < max_cycles && !env.failed_stall) begin
      @(posedge clk);
    end
    if (!env.finished) begin
      env.ref_m.error($sformatf("watchdog: traffic after reset not finished at cycle %0d", cyc));
      env.ref_m.dump_open(8);
    end
    env_on = 1'b0;
    error_checks();
  endtask

  initial begin
    int    seed;
    int    init_seed;
    int    value;
    string mix;
    string records;

    // A run from random initial values gets its initial-value seed as the
    // simulator seed, so the stimulus is reseeded here from seed before the
    // first draw, and does not change with the initial values
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("init_seed=%d", init_seed)) begin
      void'($urandom(seed));
      $display("initial values from seed %0d", init_seed);
    end

    env      = new();
    rst_want = '{default: 1'b1};
    link_cut = 1'b0;
    cyc      = 0;
    if ($value$plusargs("link_up_at=%d", link_up_at)) begin
      link_wait = 1'b1;
      $display("link held down after the system reset until timeline %0d", link_up_at);
    end
    for (int b = 0; b < BRIDGES; b++) begin
      psel[b]    = 1'b0;
      penable[b] = 1'b0;
      pwrite[b]  = 1'b0;
      paddr[b]   = '0;
      pwdata[b]  = '0;
    end

    // Options
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("table=%s", table_path)) table_path = "table/rw_table.hex";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 3000;
    case (test)
      "reset", "table_rd", "reload", "hammer", "reset_alone": env.test = "random";
      default:                                                env.test = test;
    endcase
    if ($value$plusargs("ops=%d", value)) env.ops_target = value;
    if ($value$plusargs("pool=%d", value)) env.pool = value;
    if ($value$plusargs("rate=%d", value)) env.rate_pct = value;
    if ($value$plusargs("lines=%d", value)) env.stream_lines = value;
    if ($value$plusargs("stream_store=%d", value)) env.stream_store_pct = value;
    if ($value$plusargs("stream_wb=%d", value)) env.stream_wb_pct = value;
    if ($value$plusargs("probes=%d", value)) env.probes = value;
    if ($value$plusargs("probe_gap=%d", value)) env.probe_gap = value;
    if ($value$plusargs("expect_ports_busy=%d", value)) env.expect_ports_busy = value;
    if ($value$plusargs("one_way=%d", value)) env.both_ways = (value == 0);
    if ($value$plusargs("init_random=%d", value)) env.init_random = (value != 0);
    if ($value$plusargs("home_lat=%d", value)) env.home_lat = value;
    if ($value$plusargs("fab_lat=%d", value)) env.fab_lat = value;
    if ($value$plusargs("jitter=%d", value)) env.jitter = value;
    if ($value$plusargs("ack_delay=%d", value)) env.ack_delay = value;
    if ($value$plusargs("fab_starve=%d", value)) env.fab_starve_pct = value;
    if ($value$plusargs("fab_starve_len=%d", value)) env.fab_starve_len = value;
    if ($value$plusargs("fab_starve_mask=%h", value)) env.fab_starve_mask = value;
    if ($value$plusargs("service=%d", value)) env.service_max = value;
    if ($value$plusargs("send_gap=%d", value)) env.send_gap_pct = value;
    if ($value$plusargs("link_delay=%d", value)) env.link_delay = value;
    if ($value$plusargs("link_bp=%d", value)) env.link_bp_pct = value;
    if ($value$plusargs("link_starve=%d", value)) env.link_starve_pct = value;
    if ($value$plusargs("link_starve_len=%d", value)) env.link_starve_len = value;
    if ($value$plusargs("link_starve_mask=%h", value)) env.link_starve_mask = value;
    if ($value$plusargs("link_stall=%d", value)) env.link_stall_per_mille = value;
    if ($value$plusargs("link_stall_len=%d", value)) env.link_stall_len = value;
    if ($value$plusargs("fab_hold=%d", value)) env.fab_hold_per_mille = value;
    if ($value$plusargs("fab_hold_len=%d", value)) env.fab_hold_len = value;
    if ($value$plusargs("req_hold=%d", value)) env.req_hold_per_mille = value;
    if ($value$plusargs("req_hold_len=%d", value)) env.req_hold_len = value;
    if ($value$plusargs("mix=%s", mix)) begin
      int total;
      total = 0;
      if ($sscanf(mix, "%d,%d,%d,%d,%d,%d,%d", env.mix[AOP_RDS], env.mix[AOP_RDU],
                  env.mix[AOP_CLU], env.mix[AOP_WB], env.mix[AOP_EVICT], env.mix[AOP_STORE],
                  env.mix[AOP_DROP]) != AOP_COUNT) begin
        env.ref_m.error($sformatf("+mix=%s: expected seven weights", mix));
      end
      foreach (env.mix[op]) begin
        total += (env.mix[op] > 0) ? env.mix[op] : 0;
        if (env.mix[op] < 0) begin
          env.ref_m.error($sformatf("+mix=%s: negative weight", mix));
        end
      end
      if (total == 0) begin
        env.ref_m.error($sformatf("+mix=%s: every weight is zero", mix));
      end
      env.mix_vld = (total > 0);
    end
    if ($value$plusargs("snoop_all=%d", value)) env.snoop_all = (value != 0);
    if ($value$plusargs("poison=%d", value)) env.allow_poison = (value != 0);
    if ($value$plusargs("stall=%d", value)) env.stall_limit = longint'(value);
    if ($value$plusargs("local_only=%d", value)) env.local_only = (value != 0);
    if ($value$plusargs("pass_owned=%d", value)) env.pass_owned_pct = value;
    if ($value$plusargs("watch=%h", env.ref_m.watch)) env.ref_m.watch_vld = 1'b1;
    if ($value$plusargs("max_print=%d", value)) env.ref_m.max_print = value;
    if (!$value$plusargs("no_boot=%d", no_boot)) no_boot = 0;
    if ($value$plusargs("refused_boot=%d", value)) refused_boot = (value != 0);
    if ($value$plusargs("refused_swept=%d", value)) refused_swept = (value != 0);
    if ($value$plusargs("reload_refused=%d", value)) reload_refused = (value != 0);
    if (!$value$plusargs("reset_table=%s", reset_table)) reset_table = "boot";
    if ($test$plusargs("trace_print")) env.set_trace_print(1'b1);
`ifdef RW_TRACE
    env.trace_on = 1'b1;
`endif
    $display("TEST %s seed %0d size %s sockets %0d trace %0d", test, seed,
             REDUCED ? "reduced" : "full", SOCKETS, env.trace_on);
    if (SOCKETS != N_SOCK && test inside {"stream", "latency", "latency_load"}) begin
      env.ref_m.error($sformatf("test %s runs on two sockets only", test));
    end

    held_apb = $test$plusargs("apb_held");
    if (test == "reset_alone" && $value$plusargs("case=%s", case_path)) begin
      env.test = "case";
      void'(env.cs.load(case_path));
    end
    if (test == "case") begin
      if (!$value$plusargs("case=%s", case_path)) begin
        env.ref_m.error("case test without +case=<file>");
      end else begin
        void'(env.cs.load(case_path));
      end
    end

    // Reset and boot
    repeat (RESET_CYCLES) @(posedge clk);
    rst_want = '{default: 1'b0};
    @(posedge clk);
    if (read_table() && env.ref_m.errors == 0) begin
      // One row made invalid, to be driven by the traffic
      if ($value$plusargs("bad_row=%d", value)) begin
        table_image[value][63] = 1'b0;
        for (int b = 0; b < BRIDGES; b++) begin
          env.trc[b].allow_bad_row = 1'b1;
        end
      end
      if (no_boot == 0 && !refused_boot) begin
        boot_all(test == "table_rd");
        limits_all();
      end
      if (env.ref_m.errors != 0) begin
        $display("boot failed, traffic not started");
      end else if (test == "reset" && reset_table != "boot") begin
        reset_table_test(reset_table == "kept");
      end else if (test == "reset") begin
        reset_test();
      end else if (test == "reset_alone") begin
        if (!$value$plusargs("reset_sock=%d", value)) value = 1;
        if (SOCKETS == N_SOCK && !$test$plusargs("socket_kept")) begin
          reset_alone_test(value);
        end else begin
          reset_alone_s3_test(value);
        end
      end else if (test == "reload") begin
        reload_test();
      end else if (test != "table_rd") begin
        if (env.cs.quiesces.size() > 0) begin
          env.hold_finish = 1'b1;
          fork
            run_traffic();
            quiesce_timeline();
          join
        end else if (refused_boot) begin
          refused_boot_test();
        end else begin
          run_traffic();
        end
        env.check_case_deadline();
        env.report_data_ports();
        if (test == "case" && env.cs.faults.size() > 0) begin
          for (int b = 0; b < BRIDGES; b++) begin
            fault_log_check(b);
          end
        end
        error_checks();
        if (test == "hammer") begin
          if (!$value$plusargs("hammer_bound=%d", value)) value = 0;
          env.report_hammer(value);
        end
        if (test == "latency") begin
          env.report_latency();
        end else if (test == "latency_load") begin
          env.report_latency_load();
        end else if (test == "stream") begin
          // The stream uses the odd filter sets only, as its lines are homed
          // in socket 1, so half the filter is its capacity
          if (env.stream_store_pct > 0) begin
            $display("stream with writes: throughput not measured");
          end else if (env.stream_lines <= SF_SETS * SF_WAYS / 4) begin
            env.report_stream(!REDUCED, 1'b0, "stream_reads");
          end else begin
            env.report_stream(1'b0, 1'b1, "stream_beyond_filter");
          end
        end
      end
      if (env.ref_m.errors == 0 && env.finished && no_boot == 0) begin
        drain_settle();
        for (int b = 0; b < BRIDGES; b++) begin
          drain_check(b);
        end
      end
      // The trace expectations of a case, once late link answers have retired
      if (test == "case") begin
        env.cs.check_trace(env.trc, env.trace_on);
      end
    end

    // Result
    records = "";
    for (int b = 0; b < BRIDGES; b++) begin
      records = {records, (b == 0) ? "" : "/", $sformatf("%0d", env.trc[b].records)};
    end
    $display("SUMMARY cycles %0d ops %0d/%0d reads checked %0d stores %0d trace records %s", cyc,
             env.ref_m.ops_done, env.ref_m.ops_issued, env.ref_m.reads_checked,
             env.ref_m.stores_done, records);
    if (env.ref_m.errors == 0) begin
      $display("TEST PASS %s", test);
    end else begin
      $display("TEST FAIL %s (%0d errors)", test, env.ref_m.errors);
    end
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // No port takes or offers a transfer while its bridge is in reset, and a
  // link transmitter holds its flit until the link layer takes it.
  // The flit of the previous cycle is kept in a register of each bridge
  // instead of $past or $stable. Verilator 5.052 gives the wide $past of the
  // loop iterations one shared variable, written from bridge 0, so the
  // bridge 1 check compared its flit with bridge 0's.
  for (genvar s = 0; s < BRIDGES; s++) begin : g_assert
    logic                                    crd_any;
    logic                                    tx_any;
    logic                                    ready;
    logic                                    hdr_vld;
    logic                                    hdr_rdy;
    rw_hflit_t                               hdr;
    logic                                    dat_vld;
    logic                                    dat_rdy;
    logic      [FLIT_W+$bits(rw_dtag_t)-1:0] dat;
    logic                                    hdr_wait_r;
    rw_hflit_t                               hdr_last_r;
    logic                                    dat_wait_r;
    logic      [FLIT_W+$bits(rw_dtag_t)-1:0] dat_last_r;

    assign crd_any = fab_rx_req_crd[s] | fab_rx_snp_crd[s] | fab_rx_rsp_crd[s] | fab_rx_dat_crd[s];
    assign tx_any = fab_tx_req_vld[s] | fab_tx_snp_vld[s] | fab_tx_rsp_vld[s] |
        fab_tx_dat_vld[s] | lnk_tx_hdr_vld[s] | lnk_tx_dat_vld[s];
    assign ready = pready[s];
    assign hdr_vld = lnk_tx_hdr_vld[s];
    assign hdr_rdy = lnk_tx_hdr_rdy[s];
    assign hdr = lnk_tx_hdr[s];
    assign dat_vld = lnk_tx_dat_vld[s];
    assign dat_rdy = lnk_tx_dat_rdy[s];
    assign dat = {lnk_tx_dat[s], lnk_tx_dtag[s]};

    // Flit offered and not taken
    always_ff @(posedge clk) begin
      if (!rst_n[s]) begin
        hdr_wait_r <= 1'b0;
        dat_wait_r <= 1'b0;
      end else begin
        hdr_wait_r <= hdr_vld && !hdr_rdy;
        dat_wait_r <= dat_vld && !dat_rdy;
      end
      hdr_last_r <= hdr;
      dat_last_r <= dat;
    end

    // A BackInv held at the head of the link snoop queue only for the data
    // headers pushed before it (review finding DR-17), counted for the cases
    logic snoop_held;
`ifdef RW_TB_GATE
    // A netlist keeps no queue names, so its count stays at zero
    assign snoop_held = 1'b0;
`else
    assign snoop_held = g_sock[s].u_ccb.u_vca.q_vld[VC_SNP] &&
        g_sock[s].u_ccb.u_vca.crd_ok[VC_SNP] && !g_sock[s].u_ccb.u_vca.snp_clear &&
        (g_sock[s].u_ccb.u_vca.q_head[VC_SNP].op == OP_BACK_INV);
`endif

    always @(posedge clk) begin
      if (rst_n[s] && snoop_held) begin
        env.trc[s].note_snoop_held();
      end
    end

    a_reset_quiet :
    assert property (@(posedge clk) !rst_n[s] |-> !crd_any)
    else $error("s%0d credit returned during reset", s);

    a_reset_no_tx :
    assert property (@(posedge clk) !rst_n[s] |-> !tx_any)
    else $error("s%0d transmit valid during reset", s);

    a_reset_pready :
    assert property (@(posedge clk) !rst_n[s] |-> !ready)
    else $error("s%0d PREADY during reset", s);

    // Peer loss may withdraw a flit that was not taken
    a_hdr_hold :
    assert property (@(posedge clk) disable iff (!rst_n[s] || !lnk_up[s])
        hdr_wait_r |-> hdr_vld && hdr == hdr_last_r)
    else $error("s%0d header flit changed before it was taken", s);

    a_dat_hold :
    assert property (@(posedge clk) disable iff (!rst_n[s] || !lnk_up[s])
        dat_wait_r |-> dat_vld && dat == dat_last_r)
    else $error("s%0d data flit changed before it was taken", s);
  end

endmodule

// =============================================================================
// rw_gate_reset_tb.sv
// Netlist leaves reset from X with known controls
// =============================================================================

`timescale 1ns / 1ps

module rw_gate_reset_tb;

  localparam int CLK_PERIOD = 10;
  localparam int RESET_CYCLES = 20;
  localparam int CHECK_CYCLES = 200;
  localparam int N_CONTROL = 13;

  // ---------------------------------------------------------------------------
  // Clock and stimulus
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------

  // Every flop and macro word starts at X. Data inputs are left open, so they
  // read as X throughout, and only the controls of every port are driven.

  wire [N_CONTROL-1:0] control;

  rw_ccb u_ccb (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_fab_rx_req_vld(1'b0),
    .i_fab_rx_req    (),
    .o_fab_rx_req_crd(control[0]),
    .i_fab_rx_snp_vld(1'b0),
    .i_fab_rx_snp    (),
    .o_fab_rx_snp_crd(control[1]),
    .i_fab_rx_rsp_vld(1'b0),
    .i_fab_rx_rsp    (),
    .o_fab_rx_rsp_crd(control[2]),
    .i_fab_rx_dat_vld(1'b0),
    .i_fab_rx_dat    (),
    .o_fab_rx_dat_crd(control[3]),
    .o_fab_tx_req_vld(control[4]),
    .o_fab_tx_req    (),
    .i_fab_tx_req_crd(1'b0),
    .o_fab_tx_snp_vld(control[5]),
    .o_fab_tx_snp    (),
    .i_fab_tx_snp_crd(1'b0),
    .o_fab_tx_rsp_vld(control[6]),
    .o_fab_tx_rsp    (),
    .i_fab_tx_rsp_crd(1'b0),
    .o_fab_tx_dat_vld(control[7]),
    .o_fab_tx_dat    (),
    .i_fab_tx_dat_crd(1'b0),
    .o_lnk_tx_hdr_vld(control[8]),
    .o_lnk_tx_hdr    (),
    .i_lnk_tx_hdr_rdy(1'b1),
    .o_lnk_tx_dat_vld(control[9]),
    .o_lnk_tx_dat    (),
    .o_lnk_tx_dtag   (),
    .i_lnk_tx_dat_rdy(1'b1),
    .i_lnk_rx_hdr_vld(1'b0),
    .i_lnk_rx_hdr    (),
    .i_lnk_rx_dat_vld(1'b0),
    .i_lnk_rx_dat    (),
    .i_lnk_rx_dtag   (),
    .i_lnk_up        (1'b1),
    .i_psel          (1'b0),
    .i_penable       (1'b0),
    .i_pwrite        (1'b0),
    .i_paddr         (),
    .i_pwdata        (),
    .o_prdata        (),
    .o_pready        (control[10]),
    .o_pslverr       (control[11]),
    .o_irq           (control[12])
  );

  // ---------------------------------------------------------------------------
  // Reset and check
  // ---------------------------------------------------------------------------

  string names[N_CONTROL] = '{
      "o_fab_rx_req_crd",
      "o_fab_rx_snp_crd",
      "o_fab_rx_rsp_crd",
      "o_fab_rx_dat_crd",
      "o_fab_tx_req_vld",
      "o_fab_tx_snp_vld",
      "o_fab_tx_rsp_vld",
      "o_fab_tx_dat_vld",
      "o_lnk_tx_hdr_vld",
      "o_lnk_tx_dat_vld",
      "o_pready",
      "o_pslverr",
      "o_irq"
  };

  int errors;

  // The last reset cycle is checked too, because no port may offer or accept
  // a transfer while the logic behind it is in reset
  task automatic check(input string when);
    for (int i = 0; i < N_CONTROL; i++) begin
      if (control[i] !== 1'b0 && control[i] !== 1'b1) begin
        if (errors < 20) begin
          $display("ERROR %s is %b %s", names[i], control[i], when);
        end
        errors++;
      end
    end
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check("in the last reset cycle");
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check($sformatf("in cycle %0d after reset", cycle + 1));
    end

    if (errors == 0) begin
      $display("GATE PASS every control output known after reset, %0d cycles checked",
               CHECK_CYCLES);
    end else begin
      $display("GATE FAIL %0d unknown control samples", errors);
    end
    $finish;
  end

endmodule

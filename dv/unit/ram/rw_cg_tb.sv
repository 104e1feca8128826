// =============================================================================
// rw_cg_tb.sv
// Clock-gate wrapper testbench
// =============================================================================

module rw_cg_tb;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int CYCLES = 4000;
  localparam int HALF = 5;

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  logic        gclk;
  logic        en_r;
  logic        en_glitch;
  logic        en;
  logic [15:0] src_r;
  logic [15:0] gated_r;
  logic [15:0] chain_r;
  int          edges;
  int          errors;

  initial clk = 1'b0;
  always #HALF clk = ~clk;

  // The enable is a flop output, as in the design, plus a pulse that the
  // bench raises while the clock is high, which the latch must hide
  assign en = en_r | en_glitch;

  rw_cg u_cg (
    .i_clk(clk),
    .i_en (en),
    .o_clk(gclk)
  );

  // Source and the gated flop that samples it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_r <= '0;
      en_r  <= 1'b0;
    end else begin
      src_r <= src_r + 16'd1;
      en_r  <= ($urandom_range(2) == 0);
    end
  end

  always_ff @(posedge gclk) begin
    gated_r <= src_r;
  end

  // An ungated flop fed by the gated one, which must see the old value
  always_ff @(posedge clk) begin
    chain_r <= gated_r;
  end

  always_ff @(posedge gclk) begin
    edges <= edges + 1;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  // The model samples at every clock edge, with the values before the edge
  logic [15:0] exp_gated;
  logic        exp_known;
  logic        chain_known;
  int          exp_edges;
  int          base_edges;

  task automatic fail(string what, logic [15:0] exp, logic [15:0] got);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s at %0t: expected %04h, got %04h", what, $time, exp, got);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors      = 0;
    exp_edges   = 0;
    exp_known   = 1'b0;
    chain_known = 1'b0;
    en_glitch   = 1'b0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    base_edges = edges;

    for (int i = 0; i < CYCLES; i++) begin
      logic        open;
      logic [15:0] src_old;
      logic [15:0] gated_old;

      // Values just before the edge
      @(negedge clk);
      #(HALF - 1);
      open      = en;
      src_old   = src_r;
      gated_old = gated_r;
      @(posedge clk);
      #1;

      if (chain_known && chain_r != gated_old) begin
        fail("ungated flop after the gated one", gated_old, chain_r);
      end
      chain_known = exp_known;
      if (open) begin
        exp_gated = src_old;
        exp_known = 1'b1;
        exp_edges++;
      end
      if (exp_known && gated_r != exp_gated) fail("gated flop", exp_gated, gated_r);
      if (edges - base_edges != exp_edges) begin
        fail("gated clock edges", 16'(exp_edges), 16'(edges - base_edges));
      end

      // A pulse on the enable in the high phase gives no edge
      if ($urandom_range(3) == 0) begin
        #1 en_glitch = 1'b1;
        #1 en_glitch = 1'b0;
      end
    end

    if (exp_edges == 0 || exp_edges == CYCLES) fail("enable mix", 16'd1, 16'(exp_edges));
    if (errors == 0) begin
      $display("PASS rw_cg_tb edges=%0d of %0d", exp_edges, CYCLES);
    end else begin
      $display("FAIL rw_cg_tb errors=%0d", errors);
    end
    $finish;
  end

endmodule

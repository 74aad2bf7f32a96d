// -----------------------------------------------------------------------------
// tb_ram.sv : RAM wrappers, flops or macro tiling
// -----------------------------------------------------------------------------
module tb_ram;

  localparam int unsigned NumChecks = 8;
  localparam int unsigned WatchdogLimit = 100000;

  logic                 clk;
  logic                 run;
  logic [NumChecks-1:0] done;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Data groups at 32, 128 and 256 KiB, a small array, tag and fill arrays
  tb_ram_sp_check #(
      .Depth(64),
      .Width(576)
  ) u_sp_64 (
      .clk (clk),
      .run (run),
      .done(done[0])
  );
  tb_ram_sp_check #(
      .Depth(256),
      .Width(576)
  ) u_sp_256 (
      .clk (clk),
      .run (run),
      .done(done[1])
  );
  tb_ram_sp_check #(
      .Depth(512),
      .Width(576)
  ) u_sp_512 (
      .clk (clk),
      .run (run),
      .done(done[2])
  );
  tb_ram_sp_check #(
      .Depth(16),
      .Width(100)
  ) u_sp_flop (
      .clk (clk),
      .run (run),
      .done(done[3])
  );
  tb_ram_1r1w_check #(
      .Depth(64),
      .Width(328)
  ) u_rf_64 (
      .clk (clk),
      .run (run),
      .done(done[4])
  );
  tb_ram_1r1w_check #(
      .Depth(128),
      .Width(512)
  ) u_rf_128 (
      .clk (clk),
      .run (run),
      .done(done[5])
  );
  tb_ram_1r1w_check #(
      .Depth(16),
      .Width(344)
  ) u_rf_16 (
      .clk (clk),
      .run (run),
      .done(done[6])
  );
  tb_ram_1r1w_check #(
      .Depth(32),
      .Width(40)
  ) u_rf_flop (
      .clk (clk),
      .run (run),
      .done(done[7])
  );

  initial begin
    int unsigned cycles;
    run    = 1'b0;
    cycles = 0;
    repeat (2) @(negedge clk);
    run = 1'b1;
    while (!(&done)) begin
      @(negedge clk);
      cycles++;
      if (cycles > WatchdogLimit) begin
        $fatal(1, "watchdog: %0d cycles", cycles);
      end
    end
`ifdef DH_ASAP7_MACROS
    $display("macro tiling checked");
`endif
    $display("TEST PASSED ram");
    $finish;
  end

endmodule

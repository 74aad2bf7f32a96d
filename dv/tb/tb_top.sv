// -----------------------------------------------------------------------------
// tb_top.sv : top-level testbench around dh_top
// -----------------------------------------------------------------------------
module tb_top
  import dh_pkg::*;
  import dh_tb_pkg::*;
  import dh_tb_tests_pkg::*;
#(
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned NumTrackers   = DefaultTrackers,
    parameter int unsigned CapacityKib   = DefaultCapacityKib,
    parameter int unsigned NumPartitions = DefaultPartitions
);

  localparam int HalfPeriod = 5;

  // ===========================================================================
  // Clock and interfaces
  // ===========================================================================
  logic clk;

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  // Assertions start after the first clock edge. A two-state simulator starts
  // every flop at a random value and clears a flop with an asynchronous reset
  // only on an edge of that reset or at a clock edge. A unit whose reset flop
  // starts low therefore keeps its power-on values until the first edge, while
  // the reset its checkers see is already low.
  initial begin
    $assertoff(0, u_dut);
    @(posedge clk);
    @(negedge clk);
    $asserton(0, u_dut);
  end

  tb_eng_if eng_if[MaxPorts] (.clk(clk));
  tb_host_if host_if (.clk(clk));
  tb_apb_if apb_if (.clk(clk));

  virtual tb_eng_if eng_vif[MaxPorts];

  // ===========================================================================
  // Engine port wiring
  // ===========================================================================
  logic    [NumPorts-1:0] eng_awvalid;
  logic    [NumPorts-1:0] eng_awready;
  axi_aw_t [NumPorts-1:0] eng_aw;
  logic    [NumPorts-1:0] eng_wvalid;
  logic    [NumPorts-1:0] eng_wready;
  axi_w_t  [NumPorts-1:0] eng_w;
  logic    [NumPorts-1:0] eng_bvalid;
  logic    [NumPorts-1:0] eng_bready;
  axi_b_t  [NumPorts-1:0] eng_b;
  logic    [NumPorts-1:0] eng_arvalid;
  logic    [NumPorts-1:0] eng_arready;
  axi_ar_t [NumPorts-1:0] eng_ar;
  logic    [NumPorts-1:0] eng_rvalid;
  logic    [NumPorts-1:0] eng_rready;
  axi_r_t  [NumPorts-1:0] eng_r;

  for (genvar p = 0; p < MaxPorts; p++) begin : g_port
    initial eng_vif[p] = eng_if[p];
    if (p < NumPorts) begin : g_live
      assign eng_awvalid[p]     = eng_if[p].awvalid;
      assign eng_aw[p]          = eng_if[p].aw;
      assign eng_wvalid[p]      = eng_if[p].wvalid;
      assign eng_w[p]           = eng_if[p].w;
      assign eng_bready[p]      = eng_if[p].bready;
      assign eng_arvalid[p]     = eng_if[p].arvalid;
      assign eng_ar[p]          = eng_if[p].ar;
      assign eng_rready[p]      = eng_if[p].rready;
      assign eng_if[p].awready  = eng_awready[p];
      assign eng_if[p].wready   = eng_wready[p];
      assign eng_if[p].bvalid   = eng_bvalid[p];
      assign eng_if[p].b        = eng_b[p];
      assign eng_if[p].arready  = eng_arready[p];
      assign eng_if[p].rvalid   = eng_rvalid[p];
      assign eng_if[p].r        = eng_r[p];
    end else begin : g_absent
      assign eng_if[p].awready  = 1'b0;
      assign eng_if[p].wready   = 1'b0;
      assign eng_if[p].bvalid   = 1'b0;
      assign eng_if[p].b        = '0;
      assign eng_if[p].arready  = 1'b0;
      assign eng_if[p].rvalid   = 1'b0;
      assign eng_if[p].r        = '0;
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  dh_top #(
      .NumPorts     (NumPorts),
      .NumTrackers  (NumTrackers),
      .CapacityKib  (CapacityKib),
      .NumPartitions(NumPartitions)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (host_if.rst_n),
      .eng_awvalid           (eng_awvalid),
      .eng_awready           (eng_awready),
      .eng_aw                (eng_aw),
      .eng_wvalid            (eng_wvalid),
      .eng_wready            (eng_wready),
      .eng_w                 (eng_w),
      .eng_bvalid            (eng_bvalid),
      .eng_bready            (eng_bready),
      .eng_b                 (eng_b),
      .eng_arvalid           (eng_arvalid),
      .eng_arready           (eng_arready),
      .eng_ar                (eng_ar),
      .eng_rvalid            (eng_rvalid),
      .eng_rready            (eng_rready),
      .eng_r                 (eng_r),
      .d2h_req_valid         (host_if.d2h_req_valid),
      .d2h_req               (host_if.d2h_req),
      .d2h_req_credit_return (host_if.d2h_req_credit_return),
      .d2h_rsp_valid         (host_if.d2h_rsp_valid),
      .d2h_rsp               (host_if.d2h_rsp),
      .d2h_rsp_credit_return (host_if.d2h_rsp_credit_return),
      .d2h_data_valid        (host_if.d2h_data_valid),
      .d2h_data              (host_if.d2h_data),
      .d2h_data_credit_return(host_if.d2h_data_credit_return),
      .h2d_req_valid         (host_if.h2d_req_valid),
      .h2d_req               (host_if.h2d_req),
      .h2d_req_credit_return (host_if.h2d_req_credit_return),
      .h2d_rsp_valid         (host_if.h2d_rsp_valid),
      .h2d_rsp               (host_if.h2d_rsp),
      .h2d_rsp_credit_return (host_if.h2d_rsp_credit_return),
      .h2d_data_valid        (host_if.h2d_data_valid),
      .h2d_data              (host_if.h2d_data),
      .h2d_data_credit_return(host_if.h2d_data_credit_return),
      .apb_psel              (apb_if.psel),
      .apb_penable           (apb_if.penable),
      .apb_pwrite            (apb_if.pwrite),
      .apb_paddr             (apb_if.paddr),
      .apb_pwdata            (apb_if.pwdata),
      .apb_pstrb             (apb_if.pstrb),
      .apb_pprot             (apb_if.pprot),
      .apb_pready            (apb_if.pready),
      .apb_prdata            (apb_if.prdata),
      .apb_pslverr           (apb_if.pslverr),
      .irq                   (apb_if.irq)
  );

  tb_model_chk u_model_chk (
      .clk                  (clk),
      .rst_n                (host_if.rst_n),
      .model_snoop_before_go(host_if.model_snoop_before_go),
      .model_writer_conflict(host_if.model_writer_conflict)
  );

`ifdef DH_RAM_BACKDOOR
  // ===========================================================================
  // Data RAM backdoor
  // ===========================================================================
  localparam int unsigned RamRowWidth = $clog2(sets_per_bank(CapacityKib) * WaysPerGroup);
  localparam int unsigned CodeBitWidth = $clog2(CodedLineWidth);

  // Flip at the falling edge, away from the RAM's own writes
  task automatic apply_ram_flips(tb_env env);
    forever begin
      @(negedge clk);
      while (env.ram_flips.size() > 0) begin
        ram_flip_t               flip     = env.ram_flips.pop_front();
        logic [ RamRowWidth-1:0] row      = RamRowWidth'(flip.row);
        logic [CodeBitWidth-1:0] position = CodeBitWidth'(flip.position);
        case ({
          flip.bank[1:0], flip.group[0]
        })
          3'b000:  u_dut.u_data.gen_bank[0].u_bank.gen_group[0].u_ram.gen_flop.backdoor_flip(row, position);
          3'b001:  u_dut.u_data.gen_bank[0].u_bank.gen_group[1].u_ram.gen_flop.backdoor_flip(row, position);
          3'b010:  u_dut.u_data.gen_bank[1].u_bank.gen_group[0].u_ram.gen_flop.backdoor_flip(row, position);
          3'b011:  u_dut.u_data.gen_bank[1].u_bank.gen_group[1].u_ram.gen_flop.backdoor_flip(row, position);
          3'b100:  u_dut.u_data.gen_bank[2].u_bank.gen_group[0].u_ram.gen_flop.backdoor_flip(row, position);
          3'b101:  u_dut.u_data.gen_bank[2].u_bank.gen_group[1].u_ram.gen_flop.backdoor_flip(row, position);
          3'b110:  u_dut.u_data.gen_bank[3].u_bank.gen_group[0].u_ram.gen_flop.backdoor_flip(row, position);
          default: u_dut.u_data.gen_bank[3].u_bank.gen_group[1].u_ram.gen_flop.backdoor_flip(row, position);
        endcase
      end
    end
  endtask
`endif

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    tb_cfg       cfg;
    tb_env       env;
    string       name;
    int unsigned seed;
    host_if.rst_n = 1'b1;
    host_if.model_snoop_before_go = 1'b0;
    host_if.model_writer_conflict = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke_rdshared";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    tb_rand::seed(seed);
    cfg                = new();
    cfg.num_ports      = NumPorts;
    cfg.num_trackers   = NumTrackers;
    cfg.capacity_kib   = CapacityKib;
    cfg.num_partitions = NumPartitions;
    cfg.derive();
    // more errors before the stop, for triage; the test still fails at its end
    void'($value$plusargs("MAX_ERRORS=%d", cfg.max_errors));
    #1;
    host_if.rst_n = 1'b0;
    env           = new(cfg, host_if, apb_if, HalfPeriod);
    env.test_name = name;
    env.model.test_name = name;
    for (int p = 0; p < NumPorts; p++) env.add_port(p, eng_vif[p]);
    env.reset_left = 10;
    $display("tb_top: test %s seed %0d, %0d ports, %0d trackers, %0d KiB, %0d partitions", name,
             seed, NumPorts, NumTrackers, CapacityKib, NumPartitions);
`ifdef DH_RAM_BACKDOOR
    env.backdoor_built = 1'b1;
    fork
      apply_ram_flips(env);
    join_none
`endif
    fork
      env.run();
    join_none
    tb_tests::run_test(name, env);
  end

endmodule

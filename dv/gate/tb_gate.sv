// -----------------------------------------------------------------------------
// tb_gate.sv : netlist reset from X and one read
// -----------------------------------------------------------------------------
module tb_gate
  import dh_pkg::*;
#(
    parameter int unsigned NumPorts      = DefaultPorts,
    parameter int unsigned NumTrackers   = DefaultTrackers,
    parameter int unsigned CapacityKib   = DefaultCapacityKib,
    parameter int unsigned NumPartitions = DefaultPartitions
);

  // verilog_format: off
  localparam int          HalfPeriod      = 5;
  localparam int unsigned PowerUpCycles   = 3;
  localparam int unsigned ResetCycles     = 10;
  localparam int unsigned ApbAfterRelease = 8;
  localparam int unsigned WatchdogCycles  = 4000;
  localparam int unsigned MaxReports      = 20;
  localparam int unsigned DrainCycles     = 40;
  localparam int unsigned D2hCredits      = 4;
  localparam int unsigned GoDelay         = 3;
  localparam int unsigned DataDelay       = 6;

  // Interface Specification, register map and host credits
  localparam logic [11:0] VersionAddr     = 12'h004;
  localparam logic [11:0] ConfigAddr      = 12'h008;
  localparam logic [15:0] VersionValue    = 16'h0100;
  localparam int unsigned H2dReqEntries   = 16;
  localparam int unsigned H2dRspEntries   = 4;
  localparam int unsigned H2dDataEntries  = 4;

  localparam logic [PaddrWidth-1:0] ReadAddr = 52'h0_0000_0001_2340;
  localparam line_addr_t            ReadLine = ReadAddr[PaddrWidth-1:LineOffsetWidth];
  localparam axi_id_t               ReadId   = 8'h5a;
  // verilog_format: on

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================
  logic                   clk;
  logic                   rst_n;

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

  logic                   d2h_req_valid;
  d2h_req_t               d2h_req;
  logic                   d2h_req_credit_return;
  logic                   d2h_rsp_valid;
  d2h_rsp_t               d2h_rsp;
  logic                   d2h_rsp_credit_return;
  logic                   d2h_data_valid;
  d2h_data_t              d2h_data;
  logic                   d2h_data_credit_return;
  logic                   h2d_req_valid;
  h2d_req_t               h2d_req;
  logic                   h2d_req_credit_return;
  logic                   h2d_rsp_valid;
  h2d_rsp_t               h2d_rsp;
  logic                   h2d_rsp_credit_return;
  logic                   h2d_data_valid;
  h2d_data_t              h2d_data;
  logic                   h2d_data_credit_return;

  logic                   apb_psel;
  logic                   apb_penable;
  logic                   apb_pwrite;
  logic    [        11:0] apb_paddr;
  logic    [        31:0] apb_pwdata;
  logic    [         3:0] apb_pstrb;
  logic    [         2:0] apb_pprot;
  logic                   apb_pready;
  logic    [        31:0] apb_prdata;
  logic                   apb_pslverr;
  logic                   irq;

  initial clk = 1'b0;
  always #HalfPeriod clk = ~clk;

  dh_top #(
      .NumPorts     (NumPorts),
      .NumTrackers  (NumTrackers),
      .CapacityKib  (CapacityKib),
      .NumPartitions(NumPartitions)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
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
      .d2h_req_valid         (d2h_req_valid),
      .d2h_req               (d2h_req),
      .d2h_req_credit_return (d2h_req_credit_return),
      .d2h_rsp_valid         (d2h_rsp_valid),
      .d2h_rsp               (d2h_rsp),
      .d2h_rsp_credit_return (d2h_rsp_credit_return),
      .d2h_data_valid        (d2h_data_valid),
      .d2h_data              (d2h_data),
      .d2h_data_credit_return(d2h_data_credit_return),
      .h2d_req_valid         (h2d_req_valid),
      .h2d_req               (h2d_req),
      .h2d_req_credit_return (h2d_req_credit_return),
      .h2d_rsp_valid         (h2d_rsp_valid),
      .h2d_rsp               (h2d_rsp),
      .h2d_rsp_credit_return (h2d_rsp_credit_return),
      .h2d_data_valid        (h2d_data_valid),
      .h2d_data              (h2d_data),
      .h2d_data_credit_return(h2d_data_credit_return),
      .apb_psel              (apb_psel),
      .apb_penable           (apb_penable),
      .apb_pwrite            (apb_pwrite),
      .apb_paddr             (apb_paddr),
      .apb_pwdata            (apb_pwdata),
      .apb_pstrb             (apb_pstrb),
      .apb_pprot             (apb_pprot),
      .apb_pready            (apb_pready),
      .apb_prdata            (apb_prdata),
      .apb_pslverr           (apb_pslverr),
      .irq                   (irq)
  );

  // ===========================================================================
  // Shared state
  // ===========================================================================
  // Inputs change at the falling edge, and outputs are sampled one time unit
  // before the rising edge, where the zero-delay netlist has settled.
  int unsigned              cycle;
  int unsigned              errors;
  int unsigned              reports;
  logic                     reset_seen;
  logic                     x_before_reset;

  int unsigned              host_req_credits;
  int unsigned              host_rsp_credits;
  int unsigned              host_data_credits;
  logic                     link_up;
  int unsigned              d2h_returns_left;

  int unsigned              d2h_req_count;
  logic                     go_pending;
  logic                     data_pending;
  int unsigned              go_wait;
  int unsigned              data_wait;
  cqid_t                    read_cqid;
  line_data_t               host_line;

  task automatic fail(input string what);
    errors++;
    if (reports < MaxReports) begin
      reports++;
      $display("tb_gate: cycle %0d: %s", cycle, what);
    end
  endtask

  // Line for the read, one byte per position
  function automatic line_data_t make_line();
    line_data_t line;
    for (int b = 0; b < LineBytes; b++) begin
      line[8*b+:8] = 8'(b * 37 + 8'h5c);
    end
    return line;
  endfunction

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  // The outputs of the reset table of the Interface Specification, section
  // Clock and reset. Each port's bit is checked on its own.
  logic controls_unknown;

  // Bit string of the lowest width bits, unknowns included
  function automatic string bit_text(input logic [MaxPorts-1:0] value, input int unsigned width);
    string text = "";
    for (int i = int'(width) - 1; i >= 0; i--) begin
      text = {text, $sformatf("%b", value[i])};
    end
    return text;
  endfunction

  task automatic check_known(input string name, input logic [MaxPorts-1:0] value,
                             input int unsigned width);
    if ($isunknown(value)) begin
      controls_unknown = 1'b1;
      if (reset_seen) begin
        fail($sformatf("%s is %s", name, bit_text(value, width)));
      end
    end else if (reset_seen && !rst_n && value != '0) begin
      fail($sformatf("%s is %s in reset", name, bit_text(value, width)));
    end
  endtask

  task automatic check_controls();
    axi_r_t r_payload;
    axi_b_t b_payload;
    controls_unknown = 1'b0;
    check_known("eng_awready", MaxPorts'(eng_awready), NumPorts);
    check_known("eng_wready", MaxPorts'(eng_wready), NumPorts);
    check_known("eng_arready", MaxPorts'(eng_arready), NumPorts);
    check_known("eng_bvalid", MaxPorts'(eng_bvalid), NumPorts);
    check_known("eng_rvalid", MaxPorts'(eng_rvalid), NumPorts);
    check_known("d2h_req_valid", MaxPorts'(d2h_req_valid), 1);
    check_known("d2h_rsp_valid", MaxPorts'(d2h_rsp_valid), 1);
    check_known("d2h_data_valid", MaxPorts'(d2h_data_valid), 1);
    check_known("h2d_req_credit_return", MaxPorts'(h2d_req_credit_return), 1);
    check_known("h2d_rsp_credit_return", MaxPorts'(h2d_rsp_credit_return), 1);
    check_known("h2d_data_credit_return", MaxPorts'(h2d_data_credit_return), 1);
    check_known("apb_pready", MaxPorts'(apb_pready), 1);
    check_known("apb_pslverr", MaxPorts'(apb_pslverr), 1);
    check_known("irq", MaxPorts'(irq), 1);
    if (!reset_seen) begin
      x_before_reset = x_before_reset || controls_unknown;
    end else begin
      if (irq === 1'b1) begin
        fail("irq raised with IRQ_ENABLE at its reset value");
      end

      // Payloads of valid messages. Each port's payload is copied out first,
      // because Icarus reports an unknown in a packed struct array selected by
      // a variable index when only another element holds one.
      for (int p = 0; p < NumPorts; p++) begin
        r_payload = eng_r[p];
        b_payload = eng_b[p];
        if (eng_rvalid[p] === 1'b1 && $isunknown(r_payload)) begin
          fail($sformatf(
               "port %0d R unknown: id %h resp %b last %b",
               p,
               r_payload.id,
               r_payload.resp,
               r_payload.last
               ));
          fail($sformatf("  data %h", r_payload.data));
        end
        if (eng_bvalid[p] === 1'b1 && $isunknown(b_payload)) begin
          fail($sformatf("port %0d B unknown: id %h resp %b", p, b_payload.id, b_payload.resp));
        end
      end
      if (d2h_req_valid === 1'b1 && $isunknown(d2h_req)) begin
        fail($sformatf("D2H Req payload unknown: %h", d2h_req));
      end
      if (d2h_rsp_valid === 1'b1 && $isunknown(d2h_rsp)) begin
        fail($sformatf("D2H Rsp payload unknown: %h", d2h_rsp));
      end
      if (d2h_data_valid === 1'b1 && $isunknown(d2h_data)) begin
        fail("D2H Data payload unknown");
      end
      if (apb_psel && apb_penable && apb_pready === 1'b1 && $isunknown(apb_prdata)) begin
        fail($sformatf("APB read data unknown: %h", apb_prdata));
      end
    end
  endtask

  // ===========================================================================
  // Host responder
  // ===========================================================================
  // Counts the H2D credits that the block returns, returns D2H credits from the
  // first H2D credit return on, and answers one RdShared with GO-S and data.
  logic      next_d2h_credit;
  logic      next_go;
  logic      next_data;
  h2d_rsp_t  next_rsp;
  h2d_data_t next_line;

  task automatic host_sample();
    host_req_credits += int'(h2d_req_credit_return);
    host_rsp_credits += int'(h2d_rsp_credit_return);
    host_data_credits += int'(h2d_data_credit_return);
    if (h2d_req_valid) host_req_credits--;
    if (h2d_rsp_valid) host_rsp_credits--;
    if (h2d_data_valid) host_data_credits--;
    if (host_req_credits > H2dReqEntries || host_rsp_credits > H2dRspEntries ||
        host_data_credits > H2dDataEntries) begin
      fail($sformatf(
           "H2D credits req %0d rsp %0d data %0d, above the buffers",
           host_req_credits,
           host_rsp_credits,
           host_data_credits
           ));
    end

    // The link returns D2H credits once the block returns H2D credits
    if (!link_up &&
        (h2d_req_credit_return || h2d_rsp_credit_return || h2d_data_credit_return)) begin
      link_up          = 1'b1;
      d2h_returns_left = D2hCredits;
    end
    next_d2h_credit = link_up && d2h_returns_left > 0;
    if (next_d2h_credit) d2h_returns_left--;

    // Device messages
    if (d2h_rsp_valid) fail("unexpected D2H Rsp");
    if (d2h_data_valid) fail("unexpected D2H Data");
    if (d2h_req_valid) begin
      d2h_req_count++;
      $display("tb_gate: cycle %0d: D2H Req opcode %0d cqid %h addr %h", cycle, d2h_req.opcode,
               d2h_req.cqid, d2h_req.addr);
      if (d2h_req_count > 1) begin
        fail("a second D2H Req, the repeated read should hit");
      end else if (d2h_req.opcode !== D2hRdShared) begin
        fail($sformatf("D2H Req opcode %0d, expected RdShared", d2h_req.opcode));
      end else if (d2h_req.addr !== ReadLine) begin
        fail($sformatf("D2H Req address %h, expected %h", d2h_req.addr, ReadLine));
      end else if (d2h_req.cqid[CqidWidth-1] !== CqidTracker) begin
        fail("RdShared names an eviction entry");
      end else begin
        read_cqid    = d2h_req.cqid;
        go_pending   = 1'b1;
        data_pending = 1'b1;
        go_wait      = GoDelay;
        data_wait    = DataDelay;
      end
    end

    // GO-S, then the data
    next_go   = 1'b0;
    next_data = 1'b0;
    if (go_pending) begin
      if (go_wait > 0) begin
        go_wait--;
      end else if (host_rsp_credits > 0) begin
        next_go         = 1'b1;
        go_pending      = 1'b0;
        next_rsp        = '0;
        next_rsp.opcode = H2dGo;
        next_rsp.state  = GoS;
        next_rsp.cqid   = read_cqid;
      end
    end
    if (data_pending) begin
      if (data_wait > 0) begin
        data_wait--;
      end else if (host_data_credits > 0) begin
        next_data      = 1'b1;
        data_pending   = 1'b0;
        next_line.cqid = read_cqid;
        next_line.data = host_line;
      end
    end
  endtask

  task automatic host_drive();
    d2h_req_credit_return  = next_d2h_credit;
    d2h_rsp_credit_return  = next_d2h_credit;
    d2h_data_credit_return = next_d2h_credit;
    h2d_rsp_valid          = next_go;
    h2d_rsp                = next_go ? next_rsp : '0;
    h2d_data_valid         = next_data;
    h2d_data               = next_data ? next_line : '0;
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  always begin
    @(negedge clk);
    host_drive();
    #(HalfPeriod - 1);
    check_controls();
    host_sample();
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("tb_gate: watchdog at cycle %0d", cycle);
      $display("TEST FAILED gate");
      $finish;
    end
  end

  // ===========================================================================
  // Bus tasks
  // ===========================================================================
  // Waits for the sample point of the current cycle
  task automatic sample_point();
    @(negedge clk);
    #(HalfPeriod - 1);
  endtask

  // One APB read, started in the current cycle
  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic error,
                          output int unsigned took);
    logic done;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = addr;
    took        = 1;
    @(negedge clk);
    apb_penable = 1'b1;
    done        = 1'b0;
    while (!done) begin
      #(HalfPeriod - 1);
      done  = apb_pready === 1'b1;
      data  = apb_prdata;
      error = apb_pslverr;
      took++;
      @(negedge clk);
    end
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  // One 64-byte read on port 0 and its two beats
  task automatic axi_read_line(input string what);
    axi_ar_t    request;
    axi_r_t     r_beat;
    logic       accepted;
    int unsigned beats;
    request       = '0;
    request.id    = ReadId;
    request.addr  = ReadAddr;
    request.len   = 8'd1;
    request.size  = 3'd5;
    request.burst = AxiBurstIncr;
    request.cache = 4'b1111;

    @(negedge clk);
    eng_ar[0]      = request;
    eng_arvalid[0] = 1'b1;
    accepted       = 1'b0;
    while (!accepted) begin
      #(HalfPeriod - 1);
      accepted = eng_arready[0] === 1'b1;
      @(negedge clk);
    end
    eng_arvalid[0] = 1'b0;
    eng_ar[0]      = '0;

    beats = 0;
    while (beats < 2) begin
      sample_point();
      r_beat = eng_r[0];
      if (eng_rvalid[0] === 1'b1) begin
        if (r_beat.id !== ReadId || r_beat.resp !== AxiRespOkay ||
            r_beat.last !== (beats == 1)) begin
          fail($sformatf(
               "%s beat %0d: id %h resp %0d last %b",
               what,
               beats,
               r_beat.id,
               r_beat.resp,
               r_beat.last
               ));
        end
        if (r_beat.data !== host_line[beats*AxiDataWidth+:AxiDataWidth]) begin
          fail($sformatf(
               "%s beat %0d: data %h, expected %h",
               what,
               beats,
               r_beat.data,
               host_line[beats*AxiDataWidth+:AxiDataWidth]
               ));
        end
        beats++;
      end
    end
    $display("tb_gate: cycle %0d: %s returned both beats", cycle, what);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    logic [31:0] data;
    logic        error;
    int unsigned took;
    logic [31:0] config_value;

    cycle                  = 0;
    errors                 = 0;
    reports                = 0;
    reset_seen             = 1'b0;
    x_before_reset         = 1'b0;
    host_req_credits       = 0;
    host_rsp_credits       = 0;
    host_data_credits      = 0;
    link_up                = 1'b0;
    d2h_returns_left       = 0;
    d2h_req_count          = 0;
    go_pending             = 1'b0;
    data_pending           = 1'b0;
    host_line              = make_line();
    next_d2h_credit        = 1'b0;
    next_go                = 1'b0;
    next_data              = 1'b0;

    // Idle inputs
    rst_n                  = 1'b1;
    eng_awvalid            = '0;
    eng_aw                 = '0;
    eng_wvalid             = '0;
    eng_w                  = '0;
    eng_bready             = '1;
    eng_arvalid            = '0;
    eng_ar                 = '0;
    eng_rready             = '1;
    h2d_req_valid          = 1'b0;
    h2d_req                = '0;
    h2d_rsp_valid          = 1'b0;
    h2d_rsp                = '0;
    h2d_data_valid         = 1'b0;
    h2d_data               = '0;
    d2h_req_credit_return  = 1'b0;
    d2h_rsp_credit_return  = 1'b0;
    d2h_data_credit_return = 1'b0;
    apb_psel               = 1'b0;
    apb_penable            = 1'b0;
    apb_pwrite             = 1'b0;
    apb_paddr              = '0;
    apb_pwdata             = '0;
    apb_pstrb              = '0;
    apb_pprot              = '0;
    $display("tb_gate: %0d ports, %0d trackers, %0d KiB, %0d partitions", NumPorts, NumTrackers,
             CapacityKib, NumPartitions);

    // Power-up with every flop and RAM unknown, then an asynchronous assertion
    repeat (PowerUpCycles) @(negedge clk);
    #2;
    rst_n      = 1'b0;
    reset_seen = 1'b1;
    if (!x_before_reset) begin
      fail("no control output was unknown before reset, so the run did not start from X");
    end
    repeat (ResetCycles) @(negedge clk);

    // VERSION read presented in the cycle of the release
    rst_n = 1'b1;
    $display("tb_gate: cycle %0d: reset released", cycle);
    apb_read(VersionAddr, data, error, took);
    $display("tb_gate: cycle %0d: VERSION %h in %0d cycles", cycle, data, took);
    if (data[15:0] !== VersionValue || error !== 1'b0) begin
      fail($sformatf("VERSION read %h pslverr %b, expected %h", data, error, VersionValue));
    end
    if (took > ApbAfterRelease) begin
      fail($sformatf(
           "VERSION read took %0d cycles from the release, at most %0d", took, ApbAfterRelease));
    end

    // CONFIG names the build under test
    config_value = {
      8'h00, 8'(CapacityKib / 4), 8'(NumTrackers / 2), 4'(NumPartitions - 1), 4'(NumPorts)
    };
    @(negedge clk);
    apb_read(ConfigAddr, data, error, took);
    $display("tb_gate: cycle %0d: CONFIG %h", cycle, data);
    if (data[23:0] !== config_value[23:0] || error !== 1'b0) begin
      fail($sformatf("CONFIG read %h pslverr %b, expected %h", data, error, config_value));
    end

    // Miss with GO-S and data, then a hit on the installed line
    wait (d2h_returns_left == 0 && link_up);
    axi_read_line("miss");
    if (d2h_req_count != 1) begin
      fail($sformatf("%0d D2H requests for the miss, expected 1", d2h_req_count));
    end
    axi_read_line("hit");

    // Every H2D buffer entry is back with the host
    repeat (DrainCycles) sample_point();
    if (host_req_credits != H2dReqEntries || host_rsp_credits != H2dRspEntries ||
        host_data_credits != H2dDataEntries) begin
      fail($sformatf(
           "host holds H2D credits req %0d rsp %0d data %0d, expected %0d %0d %0d",
           host_req_credits,
           host_rsp_credits,
           host_data_credits,
           H2dReqEntries,
           H2dRspEntries,
           H2dDataEntries
           ));
    end
    if (d2h_req_count != 1) begin
      fail($sformatf("%0d D2H requests in all, expected 1", d2h_req_count));
    end

    if (errors == 0) begin
      $display("TEST PASSED gate");
    end else begin
      $display("tb_gate: %0d errors", errors);
      $display("TEST FAILED gate");
    end
    $finish;
  end

endmodule

// -----------------------------------------------------------------------------
// tb_amo.sv : atomic ALU against the byte-level reference model
// -----------------------------------------------------------------------------
module tb_amo;
  import dh_pkg::*;
  import amo_model_pkg::*;

  localparam int unsigned NumOps = 200000;
  localparam int unsigned WatchdogLimit = 400000;
  localparam int unsigned Latency = 2;

  typedef struct {
    amo_op_t     op;
    line_data_t  mem_line;
    amo_result_t want;
  } pending_t;

  logic       clk;
  logic       rst_n;
  logic       data_amo_valid_d2;
  amo_op_t    data_amo_op_d2;
  line_data_t data_amo_line_d2;
  line_data_t data_amo_wdata_d2;
  logic       amo_data_write_d4;
  line_data_t amo_data_line_d4;
  line_strb_t amo_data_strb_d4;

  dh_amo u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .data_amo_valid_d2(data_amo_valid_d2),
      .data_amo_op_d2   (data_amo_op_d2),
      .data_amo_line_d2 (data_amo_line_d2),
      .data_amo_wdata_d2(data_amo_wdata_d2),
      .amo_data_write_d4(amo_data_write_d4),
      .amo_data_line_d4 (amo_data_line_d4),
      .amo_data_strb_d4 (amo_data_strb_d4)
  );

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogLimit) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Stimulus and check
  // ===========================================================================
  pending_t    in_flight      [Latency];
  bit          in_flight_valid[Latency];
  int unsigned issued;
  int unsigned checked;
  int unsigned written;
  int unsigned compare_fail;
  int unsigned seen           [string];

  function automatic line_data_t merge(line_data_t base, line_data_t data, line_strb_t strb);
    line_data_t merged = base;
    for (int index = 0; index < LineBytes; index++) begin
      if (strb[index]) begin
        merged[index*8+:8] = data[index*8+:8];
      end
    end
    return merged;
  endfunction

  task automatic check(pending_t pending);
    line_data_t got_line;
    line_strb_t want_strb;
    got_line  = merge(pending.mem_line, amo_data_line_d4, amo_data_strb_d4);
    want_strb = pending.want.written ? pending.want.location : '0;
    if (amo_data_write_d4 !== pending.want.written) begin
      $fatal(1, "op %p: write %0b, expected %0b", pending.op, amo_data_write_d4,
             pending.want.written);
    end
    if (amo_data_strb_d4 !== want_strb) begin
      $fatal(1, "op %p: strobes %h, expected %h", pending.op, amo_data_strb_d4, want_strb);
    end
    if (got_line !== pending.want.new_line) begin
      $fatal(1, "op %p: memory\n  got  %h\n  want %h\n  old  %h", pending.op, got_line,
             pending.want.new_line, pending.mem_line);
    end
    checked++;
    if (pending.want.written) begin
      written++;
    end else begin
      compare_fail++;
    end
  endtask

  function automatic string op_name(amo_kind_e kind, amo_func_e func, logic [2:0] size,
                                    logic big_endian);
    if ((kind == AmoStore) || (kind == AmoLoad)) begin
      return $sformatf("%s.%s.%0d.%s", kind.name(), func.name(), size, big_endian ? "be" : "le");
    end
    return $sformatf("%s.%0d", kind.name(), size);
  endfunction

  initial begin
    pending_t pending;
    void'($urandom(32'h5eed_a770));
    rst_n             = 1'b0;
    data_amo_valid_d2 = 1'b0;
    data_amo_op_d2    = '0;
    data_amo_line_d2  = '0;
    data_amo_wdata_d2 = '0;
    for (int index = 0; index < Latency; index++) begin
      in_flight_valid[index] = 1'b0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    while (checked < NumOps) begin
      @(negedge clk);

      // Outputs of the op driven two cycles ago
      if (in_flight_valid[Latency-1]) begin
        check(in_flight[Latency-1]);
      end else if (amo_data_write_d4 || (amo_data_strb_d4 != '0)) begin
        $fatal(1, "write without an op");
      end
      for (int index = Latency - 1; index > 0; index--) begin
        in_flight[index]       = in_flight[index-1];
        in_flight_valid[index] = in_flight_valid[index-1];
      end

      // Next op, with idle cycles now and then
      in_flight_valid[0] = 1'b0;
      data_amo_valid_d2  = 1'b0;
      data_amo_op_d2     = amo_op_t'({$urandom(), $urandom()});
      data_amo_line_d2   = random_line();
      data_amo_wdata_d2  = random_line();
      if ((issued < NumOps) && ($urandom_range(0, 9) != 0)) begin
        pending.op        = random_op();
        pending.mem_line  = random_line();
        data_amo_wdata_d2 = random_line();
        bias_compare(pending.op.kind, pending.op.size, pending.op.offset, pending.mem_line,
                     data_amo_wdata_d2);
        pending.want       = amo_apply(pending.op, pending.mem_line, data_amo_wdata_d2);
        data_amo_valid_d2  = 1'b1;
        data_amo_op_d2     = pending.op;
        data_amo_line_d2   = pending.mem_line;
        in_flight[0]       = pending;
        in_flight_valid[0] = 1'b1;
        seen[op_name(pending.op.kind, pending.op.func, pending.op.size, pending.op.big_endian)]++;
        issued++;
      end
    end

    // Every kind, function, size and byte order
    begin
      automatic int unsigned missing = 0;
      for (int kind = 0; kind < 4; kind++) begin
        for (int func = 0; func < 8; func++) begin
          for (int size = 0; size < 6; size++) begin
            for (int big = 0; big < 2; big++) begin
              automatic
              string
              name = op_name(
                  amo_kind_e'(kind), amo_func_e'(func), 3'(size), 1'(big)
              );
              if (((kind == int'(AmoCompare)) && ((size < 1) || (size > 5))) ||
                  ((kind != int'(AmoCompare)) && (size > 3))) begin
                continue;
              end
              if (!seen.exists(name)) begin
                $display("not exercised: %s", name);
                missing++;
              end
            end
          end
        end
      end
      if (missing != 0) begin
        $fatal(1, "%0d operation classes not exercised", missing);
      end
    end

    $display("%0d ops checked, %0d classes, %0d written, %0d failed compares", checked, seen.num(),
             written, compare_fail);
    $display("TEST PASSED amo");
    $finish;
  end

endmodule

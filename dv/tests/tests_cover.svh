// -----------------------------------------------------------------------------
// tests_cover.svh : register map, error cases, bursts and partition tests
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Registers
  // ===========================================================================
  localparam logic [11:0] CoverRegId = 12'h000;
  localparam logic [11:0] CoverRegVersion = 12'h004;
  localparam logic [11:0] CoverRegConfig = 12'h008;
  localparam logic [11:0] CoverRegPortPart = 12'h010;
  localparam logic [11:0] CoverRegWeightLow = 12'h014;
  localparam logic [11:0] CoverRegWeightHigh = 12'h018;
  localparam logic [11:0] CoverRegIrqStatus = 12'h020;
  localparam logic [11:0] CoverRegIrqEnable = 12'h024;
  localparam logic [11:0] CoverRegFlushStatus = 12'h03C;
  localparam logic [11:0] CoverRegCeCount = 12'h040;
  localparam logic [11:0] CoverRegUeCount = 12'h044;
  localparam logic [11:0] CoverRegProtoCount = 12'h050;
  localparam logic [11:0] CoverRegProtoLog = 12'h054;
  localparam logic [11:0] CoverRegDropCount = 12'h058;

  localparam int CoverIrqCe = 1;
  localparam int CoverIrqProto = 2;
  localparam int CoverIrqDrop = 4;

  localparam logic [2:0] ProtoGoIdleCode = 3'd0;
  localparam logic [2:0] ProtoGoTwiceCode = 3'd1;
  localparam logic [2:0] ProtoDataNoDataCode = 3'd4;
  localparam logic [2:0] ProtoPullReadCode = 3'd5;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  static task automatic expect_reg(tb_env env, logic [11:0] addr, logic [31:0] value, string what);
    logic [31:0] seen;
    env.csr_read(addr, seen);
    if (seen !== value)
      env.model.error($sformatf(
                      "%s at 0x%03h reads 0x%08h, expected 0x%08h", what, addr, seen, value));
  endtask

  static task automatic apb_access(tb_env env, bit write, logic [11:0] addr, logic [31:0] wdata,
                                   output logic [31:0] rdata, output logic slverr);
    env.apb.access(write, addr, wdata, rdata, slverr);
  endtask

  // Live tracker request of one kind for a line, or null
  static function automatic pin_req live_request(tb_env env, line_addr_t line, d2h_req_opcode_e op);
    foreach (env.model.reqs[c])
    if (env.model.reqs[c].req.addr == line && env.model.reqs[c].req.opcode == op)
      return env.model.reqs[c];
    return null;
  endfunction

  static task automatic wait_request(tb_env env, line_addr_t line, d2h_req_opcode_e op,
                                     output pin_req r);
    longint start = env.cycle;
    r = live_request(env, line, op);
    while (r == null) begin
      env.wait_cycles(1);
      r = live_request(env, line, op);
      if (env.cycle - start > 5000) begin
        env.report_outstanding();
        $fatal(1, "[%0d] %s: no %s for line 0x%0h", env.cycle, env.test_name, op.name(), line);
      end
    end
  endtask

  static task automatic send_raw_rsp(tb_env env, h2d_rsp_opcode_e opcode, go_state_e state,
                                     cqid_t cqid);
    h2d_rsp_t message = '0;
    message.opcode = opcode;
    message.state  = state;
    message.cqid   = cqid;
    env.host.raw_rsp_q.push_back(message);
    while (env.host.raw_rsp_q.size() > 0) env.wait_cycles(1);
  endtask

  static task automatic send_raw_data(tb_env env, cqid_t cqid);
    h2d_data_t message = '0;
    message.cqid = cqid;
    message.data = tb_rand::line();
    env.host.raw_data_q.push_back(message);
    while (env.host.raw_data_q.size() > 0) env.wait_cycles(1);
  endtask

  static function automatic cqid_t tracker_cqid(int index);
    return cqid_t'(index);
  endfunction

  static function automatic cqid_t evict_cqid(int index);
    return cqid_t'((1 << (CqidWidth - 1)) | index);
  endfunction

  // Clear the strobes below an unaligned start address in the first beat
  static function automatic void trim_first_beat(eng_op op);
    int unsigned nbytes = 1 << op.aw.size;
    int unsigned first = int'(op.aw.addr[4:0]) & ~(nbytes - 1);
    for (int unsigned lane = first; lane < int'(op.aw.addr[4:0]); lane++) op.wstrb[0][lane] = 1'b0;
  endfunction

  // ===========================================================================
  // Register map
  // ===========================================================================
  static task automatic t_csr_map(tb_env env);
    logic [31:0] config_value;
    logic [31:0] value;
    logic        slverr;
    logic [11:0] unlisted[$] = '{12'h00C, 12'h01C, 12'h028, 12'h05C, 12'h0FC, 12'h180, 12'h3FC, 12'h600, 12'h7FC};
    logic [11:0] beyond[$] = '{12'h800, 12'h804, 12'hA00, 12'hFFC};
    logic [11:0] read_only[$] = '{CoverRegId, CoverRegVersion, CoverRegConfig, CoverRegFlushStatus, CoverRegCeCount,
                                  CoverRegProtoCount, CoverRegDropCount};
    logic [31:0] port_parts = '0;
    start_up(env);

    // identity and reset values
    config_value = {
      8'd0,
      8'(env.cfg.capacity_kib / 4),
      8'(env.cfg.num_trackers / 2),
      4'(env.cfg.num_partitions - 1),
      4'(env.cfg.num_ports)
    };
    expect_reg(env, CoverRegId, 32'h4443_4F48, "ID");
    env.csr_read(CoverRegVersion, value);
    if (value[15:0] !== 16'h0100) env.model.error($sformatf("VERSION reads 0x%08h", value));
    expect_reg(env, CoverRegConfig, config_value, "CONFIG");
    expect_reg(env, CoverRegPortPart, 32'h0, "PORT_PART after reset");
    expect_reg(env, CoverRegWeightLow, 32'h0101_0101, "WRR_WEIGHT_LO after reset");
    expect_reg(env, CoverRegWeightHigh, 32'h0101_0101, "WRR_WEIGHT_HI after reset");
    for (logic [11:0] addr = 12'h020; addr <= 12'h058; addr += 12'h4)
      if (addr != 12'h030) expect_reg(env, addr, 32'h0, "status register after reset");
    for (int n = 0; n < 8; n++) begin
      bit present = n < int'(env.cfg.num_partitions);
      expect_reg(env, 12'(12'h100 + 16 * n), present ? 32'hFF : 32'h0, $sformatf(
                 "PART_WAYMASK(%0d)", n));
      expect_reg(env, 12'(12'h104 + 16 * n),
                 present ? {8'd0, 8'(env.cfg.num_trackers), 16'd0} : 32'h0, $sformatf(
                 "PART_TRK(%0d)", n));
      expect_reg(env, 12'(12'h108 + 16 * n), 32'h0, $sformatf("PART_EVICT(%0d)", n));
      expect_reg(env, 12'(12'h10C + 16 * n), 32'h0, $sformatf("PART_POLICY(%0d)", n));
      for (int k = 0; k < 5; k++) begin
        longint count;
        env.read_counter(n, k, count);
        if (count != 0)
          env.model.error($sformatf("PART_COUNTER(%0d,%0d) reads %0d after reset", n, k, count));
      end
    end
    if (env.apb.vif.irq !== 1'b0) env.model.error("irq high after reset");

    // read-only registers ignore writes
    foreach (read_only[i]) begin
      logic [31:0] previous;
      env.csr_read(read_only[i], previous);
      apb_access(env, 1, read_only[i], 32'hFFFF_FFFF, value, slverr);
      if (slverr !== 1'b0)
        env.model.error($sformatf("write to read-only 0x%03h answered PSLVERR", read_only[i]));
      expect_reg(env, read_only[i], previous, "read-only register after a write");
    end

    // unlisted addresses read 0, addresses from 0x800 answer PSLVERR
    foreach (unlisted[i]) begin
      apb_access(env, 1, unlisted[i], 32'hFFFF_FFFF, value, slverr);
      if (slverr !== 1'b0)
        env.model.error($sformatf("write to unlisted 0x%03h answered PSLVERR", unlisted[i]));
      apb_access(env, 0, unlisted[i], 32'h0, value, slverr);
      if (slverr !== 1'b0 || value !== 32'h0)
        env.model.error($sformatf(
                        "unlisted 0x%03h reads 0x%08h PSLVERR %0b", unlisted[i], value, slverr));
    end
    foreach (beyond[i]) begin
      apb_access(env, 1, beyond[i], 32'hFFFF_FFFF, value, slverr);
      if (slverr !== 1'b1)
        env.model.error($sformatf("write to 0x%03h answered without PSLVERR", beyond[i]));
      apb_access(env, 0, beyond[i], 32'h0, value, slverr);
      if (slverr !== 1'b1 || value !== 32'h0)
        env.model.error(
            $sformatf(
            "0x%03h reads 0x%08h PSLVERR %0b, expected 0 with PSLVERR", beyond[i], value, slverr));
    end

    // byte strobes
    env.apb.write_strobe = 4'b0101;
    env.csr_write(CoverRegWeightLow, 32'h0403_0201);
    expect_reg(env, CoverRegWeightLow, 32'h0103_0101, "WRR_WEIGHT_LO after bytes 0 and 2");
    env.apb.write_strobe = 4'b1010;
    env.csr_write(CoverRegWeightLow, 32'h0807_0605);
    expect_reg(env, CoverRegWeightLow, 32'h0803_0601, "WRR_WEIGHT_LO after bytes 1 and 3");
    env.apb.write_strobe = 4'b1110;
    env.csr_write(12'h100, 32'h0);
    expect_reg(env, 12'h100, 32'hFF, "PART_WAYMASK(0) after a write without its strobe");
    env.apb.write_strobe = 4'b0000;
    env.csr_write(CoverRegPortPart, 32'h1111_1111);
    expect_reg(env, CoverRegPortPart, 32'h0, "PORT_PART after a write with no strobe");
    env.apb.write_strobe = 4'hf;

    // read and write fields
    for (int p = 0; p < int'(env.cfg.num_ports); p++)
      port_parts[4*p+:4] = 4'((7 - p) % int'(env.cfg.num_partitions));
    env.csr_write(CoverRegPortPart, port_parts);
    expect_reg(env, CoverRegPortPart, port_parts, "PORT_PART");
    env.csr_write(CoverRegIrqEnable, 32'h1F);
    expect_reg(env, CoverRegIrqEnable, 32'h1F, "IRQ_ENABLE");
    env.csr_write(12'h104, 32'h0040_0004);
    expect_reg(env, 12'h104, 32'h0040_0004, "PART_TRK(0)");
    env.csr_write(12'h108, 32'h0000_0302);
    expect_reg(env, 12'h108, 32'h0000_0302, "PART_EVICT(0)");
    env.csr_write(12'h10C, 32'h3);
    expect_reg(env, 12'h10C, 32'h3, "PART_POLICY(0)");
    if (env.apb.vif.irq !== 1'b0) env.model.error("irq high with every status bit clear");

    // back to the reset values, then traffic on every port
    env.csr_write(CoverRegPortPart, 32'h0);
    env.csr_write(CoverRegWeightLow, 32'h0101_0101);
    env.csr_write(CoverRegIrqEnable, 32'h0);
    env.csr_write(12'h100, 32'hFF);
    env.csr_write(12'h104, {8'd0, 8'(env.cfg.num_trackers), 16'd0});
    env.csr_write(12'h108, 32'h0);
    env.csr_write(12'h10C, 32'h0);
    for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
      eng_op op;
      env.write_bytes(p, line_at(env, p % 4, 20 + p, 1250), tb_rand::line(),
                      mask_t'(tb_rand::next()), 1, op);
      env.read_line((p + 1) % int'(env.cfg.num_ports), line_at(env, p % 4, 20 + p, 1250), 1, op);
    end
    env.finish();
  endtask

  // ===========================================================================
  // Requests answered as unsupported
  // ===========================================================================
  // Each request is answered SLVERR and reaches neither the cache nor the
  // host, except the exclusive accesses, which are answered OKAY.
  static task automatic t_unsupported_requests(tb_env env);
    start_up(env);
    for (int round = 0; round < 2; round++) begin
      eng_op      ops[$];
      line_addr_t lines[$];
      longint     from;
      for (int i = 0; i < 17; i++) begin
        line_addr_t line = line_at(env, i % 4, 40 + i, 1300 + round);
        // an invalid wrap of three beats stays in its line from a multiple of three lines
        if (i == 5) line = line - line % 3;
        lines.push_back(line);
        if (round == 1) begin
          eng_op op;
          env.write_bytes(i + 1, line, tb_rand::line(), '1, 1, op);
        end
      end
      from = env.cycle;
      for (int i = 0; i < 17; i++) begin
        eng_agent              agent = env.port_agent(i);
        logic [PaddrWidth-1:0] addr = paddr_of(lines[i]);
        axi_id_t               id = axi_id_t'('hA0 + i);
        eng_op                 op;
        case (i)
          0:  op = agent.make(0, addr, 0, 5, AxiBurstFixed, 4'b1111, id);
          1:  op = agent.make(0, addr + 8, 3, 3, AxiBurstFixed, 4'b1111, id);
          2:  op = agent.make(1, addr, 0, 5, AxiBurstFixed, 4'b1111, id);
          3:  op = agent.make(1, addr, 1, 5, AxiBurstFixed, 4'b1111, id);
          4:  op = agent.make(0, addr + 16, 2, 4, AxiBurstWrap, 4'b1111, id);
          5:  op = agent.make(1, addr, 2, 4, AxiBurstWrap, 4'b1111, id);
          6:  op = agent.make(0, addr, 0, 6, AxiBurstIncr, 4'b1111, id);
          7:  op = agent.make(1, addr, 0, 6, AxiBurstIncr, 4'b1111, id);
          8:  op = agent.make(0, addr + 24, 4, 3, AxiBurstWrap, 4'b1111, id);
          9: begin
            op = agent.make(0, addr, 1, 5, AxiBurstIncr, 4'b1111, id);
            op.aw.lock = 1'b1;
          end
          10: begin
            op = agent.make(1, addr, 1, 5, AxiBurstIncr, 4'b1111, id);
            op.aw.lock = 1'b1;
          end
          11: begin
            // AtomicStore of two beats
            op = agent.atomic(addr + 8, 6'b010000, 3, 128'd3, '0, id);
            op.aw.len = 8'd1;
            op.wdata.push_back(op.wdata[0]);
            op.wstrb.push_back(op.wstrb[0]);
          end
          12: op = agent.atomic(addr + 4, 6'b100000, 3, 128'd9, '0, id);
          13: op = agent.atomic(addr + 16, 6'b110000, 4, 128'(tb_rand::next()), '0, id);
          14: op = agent.atomic(addr + 2, 6'b110001, 0, 128'd1, 128'd2, id);
          15: op = agent.atomic(addr, 6'b010011, 5, 128'(tb_rand::next()), '0, id);
          default: begin
            op = agent.atomic(addr + 8, 6'b010000, 3, 128'd5, '0, id);
            op.aw.burst = AxiBurstWrap;
            op.aw.len   = 8'd1;
            op.wdata.push_back(op.wdata[0]);
            op.wstrb.push_back(op.wstrb[0]);
          end
        endcase
        op.error_data_any = 1;
        run_op(env, i % int'(env.cfg.num_ports), op);
        expect_resp(env, op, (i inside {9, 10}) ? AxiRespOkay : AxiRespSlvErr,
                    "unsupported request");
        if (op.is_atomic && op.need_r && op.rresp.size() > 0 && op.rresp[0] != AxiRespSlvErr)
          env.model.error($sformatf(
                          "%s: R answered %s, expected SLVERR", op.name(), op.rresp[0].name()));
        ops.push_back(op);
      end

      // nothing reached the host; the exclusive read is a normal read
      foreach (lines[i]) begin
        int expected = (i == 9 && round == 0) ? 1 : 0;
        if (i == 10) continue;
        if (reqs_any(env, lines[i], from) != expected)
          env.model.error($sformatf(
                          "%s: %0d requests to the host, expected %0d",
                          ops[i].name(),
                          reqs_any(
                              env, lines[i], from
                          ),
                          expected
                          ));
      end

      // every line still holds its earlier value
      foreach (lines[i]) begin
        eng_op op;
        env.read_line(i + 3, lines[i], 1, op);
        expect_resp(env, op, AxiRespOkay, "read after an unsupported request");
      end
    end
    env.finish();
  endtask

  // ===========================================================================
  // Host protocol errors
  // ===========================================================================
  static task automatic t_proto_errors(tb_env env);
    logic [31:0] value;
    line_addr_t  line = line_at(env, 1, 33, 1350);
    line_addr_t  full = line_at(env, 2, 33, 1350);
    eng_op       op;
    pin_req      r;
    start_up(env);
    env.csr_write(CoverRegIrqEnable, 32'h1 << CoverIrqProto);

    // messages naming idle trackers and eviction entries
    send_raw_rsp(env, H2dGo, GoS, tracker_cqid(5));
    send_raw_data(env, tracker_cqid(7));
    send_raw_rsp(env, H2dWritePull, GoI, evict_cqid(3));
    send_raw_rsp(env, H2dGoWritePull, GoI, evict_cqid(9));
    env.wait_cycles(40);
    expect_reg(env, CoverRegProtoCount, 32'd4, "PROTO_ERR_COUNT after four idle messages");
    expect_reg(env, CoverRegProtoLog, {1'b1, 3'd0, tracker_cqid(5), 13'd0, ProtoGoIdleCode},
               "PROTO_ERR_LOG of the first error");
    env.csr_read(CoverRegIrqStatus, value);
    if (!value[CoverIrqProto]) env.model.error("IRQ_STATUS protocol bit not set");
    if (env.apb.vif.irq !== 1'b1) env.model.error("irq low with the protocol bit set and enabled");
    if (env.host.cred_rsp != 4 || env.host.cred_data != 4)
      env.model.error($sformatf(
                      "H2D credits held by the host %0d Rsp and %0d Data after the dropped messages",
                      env.host.cred_rsp,
                      env.host.cred_data
                      ));
    env.csr_write(CoverRegIrqStatus, 32'h1 << CoverIrqProto);
    env.csr_read(CoverRegIrqStatus, value);
    if (value[CoverIrqProto]) env.model.error("IRQ_STATUS protocol bit not cleared by writing 1");
    env.wait_cycles(2);
    if (env.apb.vif.irq !== 1'b0)
      env.model.error("irq still high after the protocol bit was cleared");

    // a second GO and a WritePull for a live RdOwn, held for its data
    env.host.hold_own_data_cycles = 300;
    op = env.port_agent(0).write_bytes(line, tb_rand::line(), 64'h00ff_0000_0000_ff00, 1, 8'h11);
    env.port_agent(0).push(op);
    wait_request(env, line, D2hRdOwn, r);
    while (!r.go_seen) env.wait_cycles(1);
    send_raw_rsp(env, H2dGo, GoE, r.req.cqid);
    send_raw_rsp(env, H2dWritePull, GoI, r.req.cqid);
    env.wait_op(op);
    expect_resp(env, op, AxiRespOkay, "write beside the dropped messages");
    env.host.hold_own_data_cycles = 0;

    // H2D Data for RdOwnNoData, before its GO
    env.host.hold_own_cycles = 300;
    op = env.port_agent(1).write_bytes(full, tb_rand::line(), '1, 1, 8'h12);
    env.port_agent(1).push(op);
    wait_request(env, full, D2hRdOwnNoData, r);
    send_raw_data(env, r.req.cqid);
    env.wait_op(op);
    expect_resp(env, op, AxiRespOkay, "full-line write beside the dropped data");
    env.host.hold_own_cycles = 0;

    env.wait_cycles(40);
    expect_reg(env, CoverRegProtoCount, 32'd7, "PROTO_ERR_COUNT after seven errors");
    expect_reg(env, CoverRegProtoLog, {1'b1, 3'd0, tracker_cqid(5), 13'd0, ProtoGoIdleCode},
               "PROTO_ERR_LOG keeps the first error");
    env.csr_read(CoverRegIrqStatus, value);
    if (!value[CoverIrqProto])
      env.model.error("IRQ_STATUS protocol bit not set by the later errors");
    env.csr_write(CoverRegIrqStatus, 32'h1 << CoverIrqProto);

    // the block goes on as before
    for (int i = 0; i < 16; i++) begin
      env.read_line(i, line_at(env, i % 4, 34 + i / 4, 1351), 1, op);
      env.write_bytes(i + 1, line_at(env, i % 4, 34 + i / 4, 1352), tb_rand::line(),
                      mask_t'(tb_rand::next()), 1, op);
    end
    env.read_line(2, line, 1, op);
    env.read_line(3, full, 1, op);
    expect_reg(env, CoverRegProtoCount, 32'd7, "PROTO_ERR_COUNT after clean traffic");
    env.finish();
  endtask

  // ===========================================================================
  // Dirty lines dropped on GO-Err
  // ===========================================================================
  static task automatic t_drop_count(tb_env env);
    int          part = part_of(env, 1);
    int          drops;
    logic [31:0] value;
    line_addr_t  lines[$];
    start_up(env);
    env.set_port_part(0, part);
    env.set_way_mask(part, 8'h01);
    env.csr_write(CoverRegIrqEnable, 32'h1 << CoverIrqDrop);
    env.cfg.go_err_ev_pct = 100;
    for (int i = 0; i < 12; i++) begin
      line_addr_t line = line_at(env, i % 2, 50, 1400 + i);
      eng_op      op;
      env.write_bytes(0, line, tb_rand::line(), (i % 3 == 0) ? '1 : mask_t'(tb_rand::next()), 1,
                      op);
      expect_resp(env, op, AxiRespOkay, "write that evicts a dirty line");
      lines.push_back(line);
    end
    env.wait_quiet();
    env.cfg.go_err_ev_pct = 0;
    env.set_way_mask(part, 8'hff);
    drops = count_of(env, D2hDirtyEvict);
    if (drops != 10) env.model.error($sformatf("%0d DirtyEvict sent, expected 10", drops));
    expect_reg(env, CoverRegDropCount, 32'(drops), "DROP_COUNT");
    env.csr_read(CoverRegIrqStatus, value);
    if (!value[CoverIrqDrop]) env.model.error("IRQ_STATUS dropped-line bit not set");
    if (env.apb.vif.irq !== 1'b1)
      env.model.error("irq low with the dropped-line bit set and enabled");
    env.csr_write(CoverRegIrqStatus, 32'h1 << CoverIrqDrop);
    env.wait_cycles(2);
    if (env.apb.vif.irq !== 1'b0)
      env.model.error("irq still high after the dropped-line bit was cleared");

    // the dropped lines read as memory holds them, the last two as written
    foreach (lines[i]) begin
      eng_op op;
      env.read_line(2, lines[i], 1, op);
      expect_resp(env, op, AxiRespOkay, "read of a dropped line");
    end
    expect_reg(env, CoverRegDropCount, 32'(drops), "DROP_COUNT after the reads");
    env.finish();
  endtask

  // ===========================================================================
  // Way masks
  // ===========================================================================
  // Partition A thrashes the sets that hold partition B's lines in B's own
  // ways. B's lines stay, and every partition hits them.
  static task automatic t_way_isolation(tb_env env);
    int          part_a = part_of(env, 1);
    int          part_b = part_of(env, 2);
    int          part_c = part_of(env, 3);
    line_addr_t  owned[$];
    bit          written[$];
    eng_op       ops[$];
    longint      from;
    longint      evictions_a;
    longint      evictions_b;
    longint      after_a;
    longint      after_b;
    if (env.cfg.num_partitions < 4 || env.cfg.num_ports < 4) begin
      env.model.error("way_isolation needs four partitions and four ports");
      env.finish();
    end
    start_up(env);
    env.set_port_part(0, part_a);
    env.set_port_part(1, part_a);
    env.set_port_part(2, part_b);
    env.set_port_part(3, part_c);
    env.set_way_mask(part_a, 8'h0f);
    env.set_way_mask(part_b, 8'hf0);
    env.set_way_mask(part_c, 8'h00);

    // B fills its four ways of sixteen sets, half of the lines written
    for (int i = 0; i < 64; i++) begin
      line_addr_t line = line_at(env, i % 4, 12 + (i / 4) % 4, 1450 + i / 16);
      eng_op      op;
      if (i % 2 == 0) env.read_line(2, line, 1, op);
      else env.write_bytes(2, line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1, op);
      owned.push_back(line);
      written.push_back(i % 2 == 1);
    end
    env.wait_quiet();
    env.read_counter(part_a, CountEvictions, evictions_a);
    env.read_counter(part_b, CountEvictions, evictions_b);

    // A misses twelve lines in each of those sets
    from = env.cycle;
    for (int i = 0; i < 192; i++) begin
      line_addr_t line = line_at(env, i % 4, 12 + (i / 4) % 4, 1460 + i / 16);
      int         port = i % 2;
      eng_op      op = (i % 3 == 0) ? env.port_agent(port).read_line(line, 1, axi_id_t'('h20 + port)) :
                       env.port_agent(port).write_bytes(line, tb_rand::line(), mask_t'(tb_rand::next()), 1,
                                                        axi_id_t'('h24 + port));
      env.port_agent(port).push(op);
      ops.push_back(op);
    end
    foreach (ops[i]) env.wait_op(ops[i]);
    foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "miss of partition A");
    env.wait_quiet();
    if (count_of(env, D2hDirtyEvict) < 64)
      env.model.error("partition A evicted too few of its own lines");
    foreach (owned[i])
      if (reqs_any(env, owned[i], from) != 0)
        env.model.error(
            $sformatf("line 0x%0h of partition B left the cache while A missed in its set", owned[i]
            ));
    env.read_counter(part_a, CountEvictions, after_a);
    env.read_counter(part_b, CountEvictions, after_b);
    if (after_b != evictions_b)
      env.model.error($sformatf(
                      "partition B eviction counter moved from %0d to %0d", evictions_b, after_b));
    if (after_a <= evictions_a) env.model.error("partition A eviction counter did not move");

    // hits in any way: B itself, A and the no-allocate partition C
    from = env.cycle;
    foreach (owned[i]) begin
      eng_op op;
      env.read_line(i % 4 == 3 ? 3 : i % 3, owned[i], 1, op);
      if (written[i] && i % 8 == 1)
        env.write_bytes(0, owned[i], tb_rand::line(), mask_t'(tb_rand::next()), 1, op);
    end
    foreach (owned[i])
      if (reqs_any(env, owned[i], from) != 0)
        env.model.error(
            $sformatf("line 0x%0h of partition B missed for a hit from another partition", owned[i]
            ));

    // a way mask of 0 makes every access non-allocating, as a flush does
    env.model.noalloc_window = 1;
    from = env.cycle;
    for (int i = 0; i < 6; i++) begin
      line_addr_t line = line_at(env, i % 4, 24 + i, 1480);
      eng_op      op;
      d2h_req_opcode_e expected = (i % 3 == 0) ? D2hRdCurr : (i % 3 == 1 ? D2hItoMWr : D2hWrInv);
      case (i % 3)
        0:       env.read_line(3, line, 1, op);
        1:       env.write_bytes(3, line, tb_rand::line(), '1, 1, op);
        default: env.write_bytes(3, line, tb_rand::line(), 64'h0ff0_0000_0000_00ff, 1, op);
      endcase
      expect_resp(env, op, AxiRespOkay, "access of a partition without ways");
      if (reqs_on(env, line, from, expected) != 1 || reqs_any(env, line, from) != 1)
        env.model.error($sformatf(
                        "line 0x%0h: %0d requests, expected one %s for a partition without ways",
                        line,
                        reqs_any(
                            env, line, from
                        ),
                        expected.name()
                        ));
      env.read_line(3, line, 1, op);
      if (reqs_any(env, line, from) != 2)
        env.model.error($sformatf("line 0x%0h: second access of a partition without ways hit", line
                        ));
    end
    env.model.noalloc_window = 0;
    env.set_way_mask(part_a, 8'hff);
    env.set_way_mask(part_b, 8'hff);
    env.set_way_mask(part_c, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Reserved eviction entries
  // ===========================================================================
  // Partition A's dirty misses in every bank fill the eviction buffer while
  // the host holds the evictions, and B keeps its two reserved entries.
  static task automatic t_evict_reserve(tb_env env);
    int         part_a = part_of(env, 1);
    int         part_b = part_of(env, 2);
    int         reserve = 2;
    int         peak_a = 0;
    bit         watching = 1;
    longint     b_start;
    int         b_early = 0;
    eng_op      ops[$];
    int         owners[$];
    if (env.cfg.num_partitions < 3 || env.cfg.num_ports < 6) begin
      env.model.error("evict_reserve needs three partitions and six ports");
      env.finish();
    end
    start_up(env);
    for (int p = 0; p < 4; p++) env.set_port_part(p, part_a);
    env.set_port_part(4, part_b);
    env.set_port_part(5, part_b);
    env.set_way_mask(part_a, 8'h0f);
    env.set_way_mask(part_b, 8'hf0);
    env.set_evict(part_b, reserve, 0);

    // dirty lines in every way of A's sets 8 to 11 and B's sets 12 and 13
    for (int i = 0; i < 64; i++) begin
      eng_op op;
      env.write_bytes(i % 4, line_at(env, i % 4, 8 + (i / 4) % 4, 1500 + i / 16), tb_rand::line(),
                      mask_t'(tb_rand::next()) | 64'h1, 1, op);
    end
    for (int i = 0; i < 32; i++) begin
      eng_op op;
      env.write_bytes(4 + i % 2, line_at(env, i % 4, 12 + (i / 4) % 2, 1510 + i / 8),
                      tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1, op);
    end
    env.wait_quiet();
    env.host.hold_evict_cycles = 400;

    fork
      while (watching) begin
        int live_a = 0;
        foreach (env.model.reqs[c]) begin
          pin_req r = env.model.reqs[c];
          int     set = int'((r.req.addr / line_addr_t'(NumBanks)) % line_addr_t'(env.cfg.bank_sets));
          if (r.req.opcode inside {D2hDirtyEvict, D2hCleanEvict} && set >= 8 && set < 12) live_a++;
        end
        if (live_a > peak_a) peak_a = live_a;
        env.wait_cycles(1);
      end
      begin
        // A misses in all four banks at once, then B
        for (int i = 0; i < 32; i++) begin
          ops.push_back(env.port_agent(i % 4).write_bytes(
                        line_at(
                            env, i % 4, 8 + (i / 4) % 4, 1520 + i / 16
                        ),
                        tb_rand::line(),
                        mask_t'(tb_rand::next()) | 64'h1,
                        1,
                        axi_id_t'('h60 + i % 4)
                        ));
          owners.push_back(i % 4);
        end
        foreach (ops[i]) env.port_agent(owners[i]).push(ops[i]);
        env.wait_cycles(150);
        b_start = env.cycle;
        for (int i = 0; i < 4; i++) begin
          eng_op op = env.port_agent(
              4 + i % 2
          ).write_bytes(
              line_at(
                  env, i % 4, 12 + i % 2, 1530
              ),
              tb_rand::line(),
              mask_t'(tb_rand::next()) | 64'h1,
              1,
              8'h68
          );
          env.port_agent(4 + i % 2).push(op);
          ops.push_back(op);
        end
        foreach (ops[i]) env.wait_op(ops[i]);
        foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "write with a dirty victim");
        watching = 0;
      end
    join
    env.host.hold_evict_cycles = 0;

    foreach (env.model.req_history[k]) begin
      pin_req r = env.model.req_history[k];
      int     set = int'((r.req.addr / line_addr_t'(NumBanks)) % line_addr_t'(env.cfg.bank_sets));
      if (r.req.opcode == D2hDirtyEvict && set >= 12 && set < 14 && r.time_sent >= b_start &&
          r.time_sent < b_start + 150)
        b_early++;
    end
    $display("[%0d] %s: A held at most %0d eviction entries, B sent %0d evictions at once",
             env.cycle, env.test_name, peak_a, b_early);
    if (peak_a > int'(NumEvictEntries) - reserve)
      env.model.error($sformatf(
                      "partition A held %0d eviction entries, more than %0d less B's reserve of %0d",
                      peak_a,
                      NumEvictEntries,
                      reserve
                      ));
    if (b_early < reserve)
      env.model.error($sformatf(
                      "partition B sent %0d evictions while A held the rest, expected its reserve of %0d",
                      b_early,
                      reserve
                      ));
    env.set_evict(part_b, 0, 0);
    env.set_way_mask(part_a, 8'hff);
    env.set_way_mask(part_b, 8'hff);
    env.finish();
  endtask

  // ===========================================================================
  // Burst shapes, ordering per ID and back-pressure
  // ===========================================================================
  static task automatic t_axi_bursts(tb_env env);
    line_addr_t page = line_addr_t'(46'h40_0000);
    eng_op      ops[$];
    int         owners[$];
    start_up(env);
    env.cfg.ready_pct     = 25;
    env.cfg.valid_gap_max = 6;

    // long INCR bursts up to a whole 4 KiB page
    begin
      eng_op op;
      int    shapes[6][3] = '{'{0, 127, 5}, '{1, 127, 5}, '{0, 255, 4}, '{1, 255, 3}, '{1, 255, 0}, '{0, 63, 5}};
      foreach (shapes[k]) begin
        int                    first_line = 64 * (k % 3);
        logic [PaddrWidth-1:0] addr = paddr_of(page + line_addr_t'(first_line));
        if (k == 3) addr += 2048;
        if (k == 4) addr += 1024 + 7;
        op = env.port_agent(
            k
        ).make(
            1'(shapes[k][0]),
            addr,
            shapes[k][1],
            shapes[k][2],
            AxiBurstIncr,
            4'b1111,
            axi_id_t'('h30 + k)
        );
        if (op.is_write)
          foreach (op.wstrb[n])
          if (tb_rand::chance(30)) op.wstrb[n] &= AxiStrbWidth'(tb_rand::next());
        ops.push_back(op);
        owners.push_back(k);
      end
    end

    // unaligned starts of narrow and full-width beats
    for (int k = 0; k < 12; k++) begin
      int                    size = k % 6;
      int                    len = int'(tb_rand::range(1, 40));
      logic [PaddrWidth-1:0] addr = paddr_of(page + line_addr_t'(256 + 64 * k)) + PaddrWidth'(tb_rand::range(1, 63));
      bit                    is_write = 1'(k % 2);
      eng_op                 op;
      op = env.port_agent(
          k
      ).make(
          is_write,
          addr,
          len,
          size,
          AxiBurstIncr,
          k % 4 == 3 ? 4'b0011 : 4'b1111,
          axi_id_t'('h40 + k)
      );
      if (is_write) trim_first_beat(op);
      ops.push_back(op);
      owners.push_back(k);
    end

    // every WRAP length at every size
    for (int size = 0; size < 6; size++) begin
      for (int b = 0; b < 4; b++) begin
        int                    beats = 2 << b;
        int unsigned           total = beats << size;
        logic [PaddrWidth-1:0] region = paddr_of(page + line_addr_t'(1024 + 64 * size + 16 * b));
        int unsigned           offset = (tb_rand::below(total) >> size) << size;
        logic [PaddrWidth-1:0] addr = region + PaddrWidth'(offset);
        for (int w = 0; w < 2; w++) begin
          int    port = size + 2 * b + w;
          eng_op op = env.port_agent(port).make(1'(w), addr, beats - 1, size, AxiBurstWrap, 4'b1111,
                                                axi_id_t'('h50 + 4 * b + w));
          ops.push_back(op);
          owners.push_back(port);
        end
      end
    end
    foreach (ops[i]) env.port_agent(owners[i]).push(ops[i]);
    foreach (ops[i]) env.wait_op(ops[i], 40000);
    foreach (ops[i]) expect_resp(env, ops[i], AxiRespOkay, "burst");
    env.wait_quiet();

    // one ID per port for misses and hits in turn
    for (int p = 0; p < int'(env.cfg.num_ports); p++) begin
      eng_op order[$];
      for (int k = 0; k < 12; k++) begin
        int         index = (k % 2 == 0) ? 2048 + 16 * p + k : k;
        line_addr_t line = page + line_addr_t'(index);
        eng_op      op;
        if (p % 2 == 0) op = env.port_agent(p).read_line(line, 1, 8'h77);
        else
          op = env.port_agent(
              p
          ).write_bytes(
              line, tb_rand::line(), mask_t'(tb_rand::next()) | 64'h1, 1, 8'h77
          );
        env.port_agent(p).push(op);
        order.push_back(op);
      end
      foreach (order[k]) env.wait_op(order[k]);

      // a response given to the wrong request of the ID would precede its fill
      foreach (order[k]) begin
        line_addr_t line = line_of(order[k].aw.addr);
        pin_req     r = order[k].is_write ? last_req(env, line, D2hRdOwn) : last_req(env, line, D2hRdShared);
        if (order[k].is_write && r == null) r = last_req(env, line, D2hRdOwnNoData);
        if (k % 2 == 1 || r == null) continue;
        if (r.time_done < 0 || r.time_done > order[k].t_end)
          env.model.error($sformatf(
                          "%s: answered at %0d, its %s done at %0d",
                          order[k].name(),
                          order[k].t_end,
                          r.req.opcode.name(),
                          r.time_done
                          ));
      end
    end
    env.finish();
  endtask

  // ===========================================================================
  // Random traffic across partitions
  // ===========================================================================
  // Partition settings change only between phases, with the ports idle
  static task automatic partition_phase(tb_env env, int phase, ref int part_of_port[8]);
    logic [7:0] masks[4] = '{8'h0f, 8'hf0, 8'h3c, 8'hff};
    logic [7:0] weights[8];
    for (int p = 0; p < 8; p++) begin
      part_of_port[p] = (p / 2 + phase) % 4;
      weights[p]      = 8'(tb_rand::below(5));
      env.set_port_part(p, part_of_port[p]);
    end
    env.set_weights(weights);
    for (int n = 0; n < 4; n++) begin
      int reserve = int'(tb_rand::range(2, 8));
      int cap = int'(tb_rand::range(16, 64));
      int entries = int'(tb_rand::range(0, 2));
      int pulls = int'(tb_rand::range(1, 4));
      env.set_way_mask(n, masks[(n+phase)%4]);
      env.set_trackers(n, reserve, cap);
      env.set_evict(n, entries, pulls);
      env.set_policy(n, (n + phase) % 4 == 3, (n + phase) % 4 == 2);
      $display(
          "[%0d] %s: phase %0d partition %0d ways 0x%02h, trackers %0d to %0d, reserved %0d entries %0d pulls",
          env.cycle, env.test_name, phase, n, masks[(n+phase)%4], reserve, cap, entries, pulls);
    end
  endtask

  // A fresh line written into one way, one bit of it flipped, then read
  static task automatic place_flip(tb_env env, int part, int index, ref line_addr_t placed[$]);
    line_addr_t line = line_at(env, index % 4, 56 + index / 4 % 8, 1900 + index / 32);
    int         way = int'(tb_rand::below(NumWays));
    int         word = int'(tb_rand::below(8));
    int         position;
    logic [31:0] mask_value;
    eng_op      op;
    env.csr_read(12'(12'h100 + 16 * part), mask_value);
    env.set_way_mask(part, 8'(1 << way));
    env.write_bytes(0, line, tb_rand::line(), '1, 1, op);
    env.set_way_mask(part, mask_value[7:0]);
    env.wait_cycles(20);
    position = tb_rand::chance(80) ? word * 64 + int'(tb_rand::below(64)) :
        int'(LineWidth) + word * 8 + int'(tb_rand::below(8));
    env.flip_code_bit(line, way, position);
    if (index % 2 == 0) env.read_line(1, line, 1, op);
    else env.write_bytes(1, line, tb_rand::line(), 64'h1 << (word * 8 + 3), 1, op);
    expect_resp(env, op, AxiRespOkay, "access to a line with a single-bit error");
    placed.push_back(line);
  endtask

  static function automatic void host_errors(tb_env env, bit enable);
    env.cfg.go_i_pct       = enable ? 3 : 0;
    env.cfg.go_err_pct     = enable ? 2 : 0;
    env.cfg.go_err_own_pct = enable ? 2 : 0;
    env.cfg.go_err_wr_pct  = enable ? 2 : 0;
    env.cfg.go_err_ev_pct  = enable ? 1 : 0;
  endfunction

  static task automatic withhold_credit(tb_env env, int cycles);
    int channel = int'(tb_rand::below(3));
    env.host.hold_credit[channel] = 1;
    env.wait_cycles(cycles);
    env.host.hold_credit[channel] = 0;
  endtask

  static task automatic t_random_partitions(tb_env env);
    line_addr_t  base = line_at(env, 0, 0, 1700);
    int unsigned cycles = 24000;
    int          part_of_port[8];
    line_addr_t  placed[$];
    line_addr_t  known[$];
    int          flips = 0;
    longint      last_busy;
    longint      done_at;
    logic [31:0] value;
    void'($value$plusargs("CYCLES=%d", cycles));
    if (env.cfg.num_ports < 8 || env.cfg.num_partitions < 4) begin
      env.model.error("random_partitions needs eight ports and four partitions");
      env.finish();
    end
    env.cfg.go_m_pct       = 30;
    env.cfg.allow_rdany    = 1;
    env.cfg.allow_wrcur    = 1;
    env.watchdog_limit     = longint'(cycles) * 4 + 100000;
    start_up(env);

    for (int phase = 0; phase < 3; phase++) begin
      int unsigned slices = cycles / 3 / 500;
      partition_phase(env, phase, part_of_port);
      host_errors(env, 0);
      for (int k = 0; k < 2; k++) begin
        place_flip(env, part_of_port[0], flips, placed);
        flips++;
      end
      host_errors(env, 1);
      env.cfg.lat_max       = (phase == 1) ? 300 : 40;
      env.cfg.credit_sparse = (phase == 2);
      env.host.hold_own_data_cycles = (phase == 2) ? 60 : 0;
      random_traffic(env, base, 12, 1);
      foreach (env.ports[p]) env.ports[p].gen_pct = int'(tb_rand::range(20, 70));
      cpu_traffic(env, base, 1);

      for (int slice = 0; slice < int'(slices); slice++) begin
        case (slice % 8)
          2: begin
            env.model.noalloc_window = 1;
            env.start_flush(FlushPartition, int'(tb_rand::below(4)), '0);
            env.wait_flush(last_busy, done_at);
            env.model.noalloc_window = 0;
          end
          4: begin
            line_addr_t line = line_at(env, slice % 4, 20 + phase, 1800 + slice);
            eng_op      op;
            env.write_bytes(int'(tb_rand::below(8)), line, tb_rand::line(),
                            mask_t'(tb_rand::next()), 1, op);
            env.start_flush(FlushAddr, 0, line);
            env.wait_flush(last_busy, done_at);
            if (reqs_on(env, line, 0, D2hClFlush) != 1)
              env.model.error(
                  $sformatf(
                  "flush of line 0x%0h sent %0d CLFlush", line, reqs_on(env, line, 0, D2hClFlush)));
            env.read_line(int'(tb_rand::below(8)), line, 1, op);
            if (reqs_any(env, line, done_at) == 0)
              env.model.error($sformatf("line 0x%0h still cached after its flush", line));
          end
          6:
          if (phase == 2 && slice == 6) begin
            env.model.noalloc_window = 1;
            env.start_flush(FlushAll, 0, '0);
            env.wait_flush(last_busy, done_at);
            env.model.noalloc_window = 0;
          end
          default: ;
        endcase

        // snoops meet the atomics, which the host CPU leaves alone
        for (int k = 0; k < 4; k++) begin
          int unsigned pick = tb_rand::below(3);
          int unsigned atomic_line = 40 + tb_rand::below(8);
          void'(env.host.snoop(
              base + line_addr_t'(atomic_line), pick == 0 ? SnpInv : (pick == 1 ? SnpData : SnpCur)
          ));
        end
        if (tb_rand::chance(40)) begin
          int held = int'(tb_rand::range(100, 400));
          withhold_credit(env, held);
          env.wait_cycles(500 - held);
        end else begin
          env.wait_cycles(500);
        end
      end
      env.stop_traffic();
      env.wait_quiet();
      $display("[%0d] %s: phase %0d done", env.cycle, env.test_name, phase);
    end

    // every line written back, then host memory against the model
    host_errors(env, 0);
    env.start_flush(FlushAll, 0, '0);
    env.wait_flush(last_busy, done_at);
    env.wait_quiet();
    env.model.known_lines(known);
    foreach (known[i])
      void'(env.model.check_bytes(
          known[i],
          env.host.host_value(
              known[i]
          ),
          '1,
          env.cycle,
          env.cycle,
          0,
          $sformatf(
              "host memory of line 0x%0h after flush-all", known[i])
      ));
    foreach (placed[i]) begin
      eng_op op;
      env.read_line(i, placed[i], 1, op);
    end
    env.csr_read(CoverRegCeCount, value);
    if (value < 32'(flips))
      env.model.error($sformatf("ECC_CE_COUNT %0d after %0d single-bit errors", value, flips));
    expect_reg(env, CoverRegUeCount, 32'd0, "ECC_UE_COUNT");
    env.csr_read(CoverRegIrqStatus, value);
    if (!value[CoverIrqCe]) env.model.error("IRQ_STATUS correctable bit not set");
    env.finish();
  endtask

  // ===========================================================================
  // Accesses in the first cycles after reset
  // ===========================================================================
  // An APB read starts in the cycle the reset input rises and completes once
  // the synchronized release lets PREADY through. The H2D credits come back in
  // consecutive cycles up to the buffer depths, and no further.
  static task automatic t_reset_first_cycle(tb_env env);
    line_addr_t base = line_at(env, 0, 0, 1600);
    start_up(env);
    for (int round = 0; round < 3; round++) begin
      logic [31:0] value;
      longint      released;
      longint      first[3];
      longint      last[3];
      int          depth[3] = '{int'(SnoopQueueDepth), 4, 4};
      if (round > 0) begin
        random_traffic(env, base, 12, round == 2);
        cpu_traffic(env, base, 1);
        env.wait_cycles(2000 + int'(tb_rand::below(500)));
      end
      env.reset_left = 3 + round;
      while (!env.in_reset) env.wait_cycles(1);
      env.stop_traffic();
      while (env.in_reset) env.wait_cycles(1);
      released = env.cycle;
      for (int c = 0; c < 3; c++) begin
        first[c] = -1;
        last[c]  = -1;
      end
      fork
        begin
          env.csr_read(CoverRegId, value);
          if (value !== 32'h4443_4F48)
            env.model.error($sformatf("ID read after reset returned 0x%08h", value));
          if (env.cycle - released > 8)
            env.model.error($sformatf("APB read after reset took %0d cycles", env.cycle - released
                            ));
        end
        // credit pulses, one per cycle from the first
        for (int cycle = 0; cycle < 60; cycle++) begin
          longint counts[3] = '{
              env.host.credits_in[0],
              env.host.credits_in[1],
              env.host.credits_in[2]
          };
          env.wait_cycles(1);
          for (int c = 0; c < 3; c++)
          if (env.host.credits_in[c] > counts[c]) begin
            if (first[c] < 0) first[c] = env.cycle;
            last[c] = env.cycle;
          end
        end
      join
      for (int c = 0; c < 3; c++) begin
        if (env.host.credits_in[c] != longint'(depth[c]))
          env.model.error($sformatf(
                          "H2D channel %0d: %0d credits after reset, expected %0d",
                          c,
                          env.host.credits_in[c],
                          depth[c]
                          ));
        else if (last[c] - first[c] + 1 != longint'(depth[c]))
          env.model.error($sformatf(
                          "H2D channel %0d: %0d credits spread over cycles %0d to %0d",
                          c,
                          depth[c],
                          first[c],
                          last[c]
                          ));
      end

      // an AXI read and write right away
      begin
        eng_op op;
        env.read_line(round, base + line_addr_t'(3), 1, op);
        expect_resp(env, op, AxiRespOkay, "read after reset");
        env.write_bytes(round + 1, base + line_addr_t'(4), tb_rand::line(), 64'hff00, 1, op);
        expect_resp(env, op, AxiRespOkay, "write after reset");
      end
    end
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_cover_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "csr_map":              t_csr_map(env);
      "unsupported_requests": t_unsupported_requests(env);
      "proto_errors":         t_proto_errors(env);
      "drop_count":           t_drop_count(env);
      "way_isolation":        t_way_isolation(env);
      "axi_bursts":           t_axi_bursts(env);
      "random_partitions":    t_random_partitions(env);
      "reset_first_cycle":    t_reset_first_cycle(env);
      "evict_reserve":        t_evict_reserve(env);
      default:                found = 0;
    endcase
  endtask

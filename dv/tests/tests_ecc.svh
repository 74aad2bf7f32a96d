// -----------------------------------------------------------------------------
// tests_ecc.svh : top-level data error and eviction counter tests
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Registers and code word
  // ===========================================================================
  localparam logic [11:0] EccRegIrqStatus = 12'h020;
  localparam logic [11:0] EccRegIrqEnable = 12'h024;
  localparam logic [11:0] EccRegCeCount = 12'h040;
  localparam logic [11:0] EccRegUeCount = 12'h044;
  localparam logic [11:0] EccRegUeAddrLo = 12'h048;
  localparam logic [11:0] EccRegUeAddrHi = 12'h04C;

  localparam int EccIrqUe = 0;
  localparam int EccIrqCe = 1;
  localparam int EccWords = 8;
  localparam int EccDataBits = 64;

  // Bit k of word w: data bits first, then the word's eight check bits
  static function automatic int ecc_position(int word, int bit_index);
    if (bit_index < EccDataBits) return word * EccDataBits + bit_index;
    return int'(LineWidth) + word * 8 + bit_index - EccDataBits;
  endfunction

  // Two distinct bits of one word: 0 both data, 1 data and check, 2 both check
  static function automatic void ecc_two_bits(int kind, output int first, output int second);
    case (kind)
      0: begin
        first  = int'(tb_rand::below(EccDataBits));
        second = (first + 1 + int'(tb_rand::below(EccDataBits - 1))) % EccDataBits;
      end
      1: begin
        first  = int'(tb_rand::below(EccDataBits));
        second = EccDataBits + int'(tb_rand::below(8));
      end
      default: begin
        first  = EccDataBits + int'(tb_rand::below(8));
        second = EccDataBits + (first - EccDataBits + 1 + int'(tb_rand::below(7))) % 8;
      end
    endcase
  endfunction

  // ===========================================================================
  // Expected error registers and interrupt
  // ===========================================================================
  class ecc_regs;
    tb_env       env;
    int unsigned ce;
    int unsigned ue;
    bit          logged;
    line_addr_t  first;
    logic [1:0]  status;
    logic [1:0]  enable;

    function new(tb_env bench);
      env    = bench;
      ce     = 0;
      ue     = 0;
      logged = 0;
      first  = '0;
      status = '0;
      enable = '0;
    endfunction

    function void saw_ce();
      ce++;
      status[EccIrqCe] = 1'b1;
    endfunction

    function void saw_ue(line_addr_t line);
      ue++;
      status[EccIrqUe] = 1'b1;
      if (!logged) first = line;
      logged = 1;
    endfunction

    task set_enable(logic [1:0] value);
      enable = value;
      env.csr_write(EccRegIrqEnable, {30'd0, value});
    endtask

    task clear(logic [1:0] bits);
      env.csr_write(EccRegIrqStatus, {30'd0, bits});
      status &= ~bits;
    endtask

    task check(string why);
      logic [31:0]           value;
      logic [31:0]           low;
      logic [31:0]           high;
      logic [PaddrWidth-1:0] paddr = paddr_of(first);
      env.wait_cycles(10);
      env.csr_read(EccRegCeCount, value);
      if (value != ce)
        env.model.error($sformatf("%s: ECC_CE_COUNT %0d, expected %0d", why, value, ce));
      env.csr_read(EccRegUeCount, value);
      if (value != ue)
        env.model.error($sformatf("%s: ECC_UE_COUNT %0d, expected %0d", why, value, ue));
      env.csr_read(EccRegUeAddrLo, low);
      env.csr_read(EccRegUeAddrHi, high);
      if (!logged && high[31])
        env.model.error(
            $sformatf(
            "%s: ECC_UE_ADDR valid (0x%08h_%08h) before any uncorrectable error", why, high, low));
      if (logged && (!high[31] || low[31:6] != paddr[31:6] || high[19:0] != paddr[51:32]))
        env.model.error($sformatf(
                        "%s: ECC_UE_ADDR 0x%08h_%08h, expected line 0x%0h (paddr 0x%0h) valid",
                        why,
                        high,
                        low,
                        first,
                        paddr
                        ));
      env.csr_read(EccRegIrqStatus, value);
      if (value[1:0] != status)
        env.model.error($sformatf(
                        "%s: IRQ_STATUS ECC bits %02b, expected %02b", why, value[1:0], status));
      if (env.apb.vif.irq !== |(status & enable))
        env.model.error(
            $sformatf(
            "%s: irq %0b with ECC status %02b and enable %02b", why, env.apb.vif.irq, status, enable
            ));
    endtask
  endclass

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  // Bring a line in as M with the given data, in exactly one way
  static task automatic ecc_place(tb_env env, int port, line_addr_t line, int way, line_t data);
    eng_op op;
    env.set_way_mask(0, 8'(1 << way));
    env.write_bytes(port, line, data, '1, 1, op);
    env.set_way_mask(0, 8'hff);
    expect_resp(env, op, AxiRespOkay, "line set-up");
    env.wait_cycles(20);
  endtask

  // Flip bits of one word of a quiet line; returns the data bits flipped
  static task automatic ecc_flip(tb_env env, line_addr_t line, int way, int word, int bits[$],
                                 output line_t flips);
    string text = "";
    flips = '0;
    foreach (bits[i]) begin
      env.flip_code_bit(line, way, ecc_position(word, bits[i]));
      if (bits[i] < EccDataBits) flips[word*EccDataBits+bits[i]] = 1'b1;
      text = {text, $sformatf(" %0d", bits[i])};
    end
    $display("[%0d] %s: line 0x%0h way %0d word %0d, bits%s flipped", env.cycle, env.test_name,
             line, way, word, text);
  endtask

  // The engine agent takes an R SLVERR beat as a GO-Err and wants all ones on
  // it, so lines read back with an uncorrectable error store all ones. The
  // flipped data bits are the zeros of the written data.
  static function automatic line_t ecc_ones_less(int word, int bits[$]);
    line_t data = '1;
    foreach (bits[i]) if (bits[i] < EccDataBits) data[word*EccDataBits+bits[i]] = 1'b0;
    return data;
  endfunction

  // Partial mask with at least one byte of the word and not every byte
  static function automatic mask_t ecc_partial_mask(int word);
    mask_t mask = mask_t'(tb_rand::next());
    mask[word*8+int'(tb_rand::below(8))] = 1'b1;
    if (mask == '1) mask[(word*8+8)%LineBytes] = 1'b0;
    return mask;
  endfunction

  static function automatic int ecc_way(int index);
    return (index * 5) % int'(NumWays);
  endfunction

  // ===========================================================================
  // Single-bit errors
  // ===========================================================================
  static task automatic t_ecc_single(tb_env env);
    ecc_regs regs = new(env);
    start_up(env);
    regs.set_enable(2'b11);
    regs.check("after reset");
    for (int i = 0; i < 24; i++) begin
      int         bank = i % 4;
      int         way = ecc_way(i);
      int         port = port_of(env, i);
      line_addr_t line = line_at(env, bank, 1 + i / 4, 300 + i);
      line_t      data = tb_rand::line();
      int         word = int'(tb_rand::below(EccWords));
      int         bits[$];
      line_t      flips;
      eng_op      op;
      string      what;
      bits.push_back(((i / 6) % 2 == 0) ? int'(tb_rand::below(EccDataBits
                     )) : EccDataBits + int'(tb_rand::below(8)));
      what = $sformatf("line 0x%0h way %0d with bit %0d of word %0d flipped", line, way, bits[0],
                       word);
      ecc_place(env, port, line, way, data);
      ecc_flip(env, line, way, word, bits, flips);
      case (i % 6)
        0, 1: begin
          env.read_line(port, line, 1, op);
          expect_resp(env, op, AxiRespOkay, {"read of ", what});
          regs.saw_ce();
          regs.check({"read of ", what});
        end
        2: begin
          // the merge must start from the corrected word
          env.write_bytes(port, line, tb_rand::line(), ecc_partial_mask(word), 1, op);
          expect_resp(env, op, AxiRespOkay, {"partial write to ", what});
          regs.saw_ce();
          regs.check({"partial write to ", what});
          env.read_line(port, line, 1, op);
          expect_resp(env, op, AxiRespOkay, {"read after a partial write to ", what});
          regs.check({"read after a partial write re-encoded ", what});
        end
        3: begin
          logic [PaddrWidth-1:0] addr = paddr_of(line) + PaddrWidth'(word * 8);
          op = env.port_agent(port).atomic(addr, 6'b100000, 3, 128'(tb_rand::next()), '0, 8'h90);
          run_op(env, port, op);
          expect_resp(env, op, AxiRespOkay, {"atomic on ", what});
          regs.saw_ce();
          regs.check({"atomic on ", what});
          env.read_line(port, line, 1, op);
          expect_resp(env, op, AxiRespOkay, {"read after an atomic on ", what});
          regs.check({"read after an atomic re-encoded ", what});
        end
        4: begin
          host_txn t = env.host.snoop(line, SnpData);
          expect_snoop(env, t, MesiM, MesiS, 1, {"SnpData of ", what});
          regs.saw_ce();
          regs.check({"SnpData of ", what});
        end
        default: begin
          line_addr_t other = line_at(env, bank, 1 + i / 4, 600 + i);
          longint     from = env.cycle;
          ecc_place(env, port, other, way, tb_rand::line());
          env.wait_quiet();
          if (reqs_on(env, line, from, D2hDirtyEvict) != 1)
            env.model.error(
                $sformatf(
                "eviction of %s: %0d DirtyEvict", what, reqs_on(env, line, from, D2hDirtyEvict)));
          regs.saw_ce();
          regs.check({"eviction of ", what});
        end
      endcase
      if (i == 11) begin
        regs.clear(2'b10);
        regs.check("after clearing the correctable bit");
      end
    end
    env.finish();
  endtask

  // ===========================================================================
  // Double-bit errors on reads
  // ===========================================================================
  static task automatic t_ecc_double_read(tb_env env);
    ecc_regs regs = new(env);
    start_up(env);
    regs.set_enable(2'b00);
    for (int i = 0; i < 12; i++) begin
      int         bank = i % 4;
      int         way = ecc_way(i);
      int         port = port_of(env, i);
      line_addr_t line = line_at(env, bank, 4 + i / 4, 400 + i);
      int         word = int'(tb_rand::below(EccWords));
      int         bits[$];
      int         first;
      int         second;
      line_t      flips;
      eng_op      op;
      string      what;
      ecc_two_bits(i % 3, first, second);
      bits = '{first, second};
      what = $sformatf("line 0x%0h way %0d with bits %0d and %0d of word %0d flipped", line, way, first, second, word);
      ecc_place(env, port, line, way, ecc_ones_less(word, bits));
      ecc_flip(env, line, way, word, bits, flips);
      env.model.ecc_flips[line] = flips;

      env.read_line(port, line, 1, op);
      expect_resp(env, op, AxiRespSlvErr, {"read of ", what});
      regs.saw_ue(line);
      regs.check({"read of ", what});

      // the error stays in the RAM and is counted again
      if (i % 2 == 0) begin
        env.read_line(port_of(env, i + 1), line, 1, op);
        expect_resp(env, op, AxiRespSlvErr, {"second read of ", what});
        regs.saw_ue(line);
        regs.check({"second read of ", what});
      end

      // the other way group of the set is untouched
      if (i % 4 == 1) begin
        line_addr_t other = line_at(env, bank, 4 + i / 4, 500 + i);
        ecc_place(env, port, other, (way + 4) % int'(NumWays), tb_rand::line());
        env.read_line(port, other, 1, op);
        expect_resp(env, op, AxiRespOkay, {"read of a clean line beside ", what});
        regs.check({"clean line beside ", what});
      end

      case (i)
        0: begin
          regs.set_enable(2'b01);
          regs.check("uncorrectable bit enabled");
          regs.clear(2'b01);
          regs.check("uncorrectable bit cleared");
        end
        5: begin
          regs.set_enable(2'b10);
          regs.check("only the correctable bit enabled");
          regs.set_enable(2'b11);
        end
        default: ;
      endcase
    end
    env.finish();
  endtask

  // ===========================================================================
  // Double-bit errors in read-modify-writes
  // ===========================================================================
  static task automatic t_ecc_double_write(tb_env env);
    ecc_regs regs = new(env);
    start_up(env);
    regs.set_enable(2'b11);
    for (int i = 0; i < 12; i++) begin
      int         bank = i % 4;
      int         way = ecc_way(i + 1);
      int         port = port_of(env, i);
      line_addr_t line = line_at(env, bank, 2 + i / 4, 700 + i);
      int         word = int'(tb_rand::below(EccWords));
      int         bits[$];
      int         first;
      int         second;
      line_t      flips;
      line_t      fresh = tb_rand::line();
      eng_op      op;
      string      what;
      ecc_two_bits(i % 3, first, second);
      bits = '{first, second};
      what = $sformatf("line 0x%0h way %0d with bits %0d and %0d of word %0d flipped", line, way, first, second, word);
      ecc_place(env, port, line, way, ecc_ones_less(word, bits));
      ecc_flip(env, line, way, word, bits, flips);
      env.model.ecc_flips[line] = flips;

      env.write_bytes(port, line, tb_rand::line(), ecc_partial_mask(word), 1, op);
      expect_resp(env, op, AxiRespSlvErr, {"partial write to ", what});
      regs.saw_ue(line);
      regs.check({"partial write to ", what});

      // the aborted write left the stored code word, error included
      env.read_line(port, line, 1, op);
      expect_resp(env, op, AxiRespSlvErr, {"read after the aborted write to ", what});
      regs.saw_ue(line);
      regs.check({"read after the aborted write to ", what});

      // a full-line write replaces the whole code word without reading it
      if (i % 2 == 1) begin
        env.write_bytes(port, line, fresh, '1, 1, op);
        expect_resp(env, op, AxiRespOkay, {"full-line write over ", what});
        env.model.ecc_flips.delete(line);
        env.read_line(port, line, 1, op);
        expect_resp(env, op, AxiRespOkay, {"read after a full-line write over ", what});
        regs.check({"full-line write over ", what});
      end
    end
    env.finish();
  endtask

  static task automatic t_ecc_double_atomic(tb_env env);
    ecc_regs regs = new(env);
    start_up(env);
    regs.set_enable(2'b11);
    for (int i = 0; i < 12; i++) begin
      int         bank = i % 4;
      int         way = ecc_way(i + 2);
      int         port = port_of(env, i);
      line_addr_t line = line_at(env, bank, 5 + i / 4, 800 + i);
      int         kind = i % 4;
      int         word = int'(tb_rand::below(EccWords));
      int         bits[$];
      int         first;
      int         second;
      int         size = 3;
      logic [5:0] atop;
      line_t      flips;
      eng_op      op;
      string      what;
      logic [PaddrWidth-1:0] addr;
      case (kind)
        0: atop = {2'b01, 1'b0, 3'(tb_rand::below(8))};
        1: atop = {2'b10, 1'(tb_rand::below(2)), 3'(tb_rand::below(8))};
        2: atop = 6'b110000;
        default: begin
          // compare value in the lower half, so in an even word
          atop = 6'b110001;
          size = 4;
          word = word & ~1;
        end
      endcase
      addr = paddr_of(line) + PaddrWidth'(word * 8);
      ecc_two_bits(i % 3, first, second);
      bits = '{first, second};
      what = $sformatf("line 0x%0h way %0d with bits %0d and %0d of word %0d flipped", line, way, first, second, word);
      ecc_place(env, port, line, way, ecc_ones_less(word, bits));
      ecc_flip(env, line, way, word, bits, flips);
      env.model.ecc_flips[line] = flips;

      op = env.port_agent(port).atomic(addr, atop, size, {tb_rand::next(), tb_rand::next()},
                                       {tb_rand::next(), tb_rand::next()}, axi_id_t'(144 + kind));
      run_op(env, port, op);
      expect_resp(env, op, AxiRespSlvErr, {"atomic on ", what});
      if (op.need_r && op.rresp.size() > 0 && op.rresp[0] != AxiRespSlvErr)
        env.model.error(
            $sformatf(
            "atomic on %s: %s answered R %s, expected SLVERR", what, op.name(), op.rresp[0].name()
            ));
      regs.saw_ue(line);
      regs.check({"atomic on ", what});

      env.read_line(port, line, 1, op);
      expect_resp(env, op, AxiRespSlvErr, {"read after the aborted atomic on ", what});
      regs.saw_ue(line);
      regs.check({"read after the aborted atomic on ", what});
    end
    env.finish();
  endtask

  // ===========================================================================
  // Double-bit errors beside a partial write or atomic
  // ===========================================================================
  // Bring a line in as E from the host, in exactly one way
  static task automatic ecc_place_clean(tb_env env, int port, line_addr_t line, int way);
    eng_op  op;
    pin_req r;
    env.cfg.allow_rdany = 1;
    env.cfg.rdany_s_pct = 0;
    env.set_policy(0, 1, 0);
    env.set_way_mask(0, 8'(1 << way));
    env.read_line(port, line, 1, op);
    env.set_way_mask(0, 8'hff);
    env.set_policy(0, 0, 0);
    expect_resp(env, op, AxiRespOkay, "clean line set-up");
    r = last_req(env, line, D2hRdAny);
    if (r == null || !r.go_seen || r.go_state != GoE)
      env.model.error($sformatf("clean line set-up: line 0x%0h not granted E", line));
    env.wait_cycles(20);
  endtask

  // Partial mask that leaves every byte of the word alone
  static function automatic mask_t ecc_mask_beside(int word);
    mask_t mask = mask_t'(tb_rand::next());
    mask[word*8+:8] = '0;
    if (mask == '0) mask[((word+1)%EccWords)*8] = 1'b1;
    return mask;
  endfunction

  // The aborted access still made the E line M, so a snoop finds it dirty
  static task automatic ecc_snoop_dirty(tb_env env, ecc_regs regs, line_addr_t line, line_t stored,
                                        string what);
    host_txn t = env.host.snoop(line, SnpData);
    expect_snoop(env, t, MesiM, MesiS, 1, {"SnpData after ", what});
    if (t.got_data && t.data.data !== stored)
      env.model.error($sformatf(
                      "SnpData after %s: forwarded data differs from the stored data in bits %s",
                      what,
                      hex_line(
                          t.data.data ^ stored
                      )
                      ));
    regs.saw_ue(line);
    regs.check({"SnpData after ", what});
    ecc_sent_to_host(env, line, stored);
  endtask

  static task automatic t_ecc_double_write_beside(tb_env env);
    ecc_regs regs = new(env);
    start_up(env);
    regs.set_enable(2'b11);
    for (int i = 0; i < 12; i++) begin
      int         bank = i % 4;
      int         way = ecc_way(i + 5);
      int         port = port_of(env, i);
      line_addr_t line = line_at(env, bank, 12 + i / 4, 1300 + i);
      bit         clean = (i % 3 == 2);
      line_t      data = clean ? initial_line(line) : tb_rand::line();
      int         word = int'(tb_rand::below(EccWords));
      int         bits[$];
      int         first;
      int         second;
      line_t      flips;
      mask_t      mask = ecc_mask_beside(word);
      eng_op      op;
      string      what;
      ecc_two_bits(i % 3, first, second);
      bits = '{first, second};
      what = $sformatf("%s line 0x%0h way %0d with bits %0d and %0d of word %0d flipped, mask 0x%016h",
                       clean ? "E" : "M", line, way, first, second, word, mask);
      if (clean) ecc_place_clean(env, port, line, way);
      else ecc_place(env, port, line, way, data);
      ecc_flip(env, line, way, word, bits, flips);
      env.model.ecc_flips[line] = flips;

      env.write_bytes(port, line, tb_rand::line(), mask, 1, op);
      expect_resp(env, op, AxiRespSlvErr, {"partial write beside the bad word of ", what});
      regs.saw_ue(line);
      regs.check({"partial write beside the bad word of ", what});

      // nothing of the line was written
      env.read_line(port, line, 1, op);
      expect_resp(env, op, AxiRespSlvErr, {"read after the aborted write to ", what});
      regs.saw_ue(line);
      regs.check({"read after the aborted write to ", what});

      if (clean) begin
        ecc_snoop_dirty(env, regs, line, data ^ flips, {"the aborted write to ", what});
      end else if (i % 2 == 1) begin
        env.write_bytes(port, line, tb_rand::line(), '1, 1, op);
        expect_resp(env, op, AxiRespOkay, {"full-line write over ", what});
        env.model.ecc_flips.delete(line);
        env.read_line(port, line, 1, op);
        expect_resp(env, op, AxiRespOkay, {"read after a full-line write over ", what});
        regs.check({"full-line write over ", what});
      end
    end
    env.finish();
  endtask

  static task automatic t_ecc_double_atomic_beside(tb_env env);
    ecc_regs regs = new(env);
    start_up(env);
    regs.set_enable(2'b11);
    for (int i = 0; i < 12; i++) begin
      int           bank = i % 4;
      int           way = ecc_way(i + 6);
      int           port = port_of(env, i);
      line_addr_t   line = line_at(env, bank, 15 + i / 4, 1400 + i);
      bit           clean = (i % 3 == 1);
      line_t        data = clean ? initial_line(line) : tb_rand::line();
      int           kind = i % 4;
      int           word = int'(tb_rand::below(EccWords));
      int           target;
      int           bits[$];
      int           first;
      int           second;
      int           size = 3;
      int unsigned  value_bytes;
      logic [5:0]   atop;
      logic [127:0] returned = '0;
      logic [127:0] stored_value = '0;
      line_t        flips;
      eng_op        op;
      string        what;
      logic [PaddrWidth-1:0] addr;

      // the operand words never include the bad word
      case (kind)
        0: atop = {2'b01, 1'b0, 3'(tb_rand::below(8))};
        1: atop = {2'b10, 1'(tb_rand::below(2)), 3'(tb_rand::below(8))};
        2: atop = 6'b110000;
        default: begin
          atop = 6'b110001;
          size = 4;
        end
      endcase
      if (size == 4) target = ((word / 2 + 1 + int'(tb_rand::below(3))) % 4) * 2;
      else target = (word + 1 + int'(tb_rand::below(EccWords - 1))) % EccWords;
      value_bytes = (atop == 6'b110001) ? 8 : 1 << size;
      addr = paddr_of(line) + PaddrWidth'(target * 8);
      ecc_two_bits(i % 3, first, second);
      bits = '{first, second};
      what = $sformatf("%s line 0x%0h way %0d with bits %0d and %0d of word %0d flipped, atomic on word %0d",
                       clean ? "E" : "M", line, way, first, second, word, target);
      if (clean) ecc_place_clean(env, port, line, way);
      else ecc_place(env, port, line, way, data);
      ecc_flip(env, line, way, word, bits, flips);
      env.model.ecc_flips[line] = flips;

      op = env.port_agent(port).atomic(addr, atop, size, {tb_rand::next(), tb_rand::next()},
                                       {tb_rand::next(), tb_rand::next()}, axi_id_t'(152 + kind));
      run_op(env, port, op);
      expect_resp(env, op, AxiRespSlvErr, {"atomic beside the bad word of ", what});

      // R carries the old value as stored
      if (op.need_r) begin
        for (int unsigned k = 0; k < value_bytes; k++) begin
          returned[k*8+:8]     = op.rdata[0][(int'(addr[4:0])+k)*8+:8];
          stored_value[k*8+:8] = data[(target*8+k)*8+:8];
        end
        if (op.rresp[0] != AxiRespSlvErr)
          env.model.error($sformatf(
                          "atomic beside the bad word of %s: %s answered R %s, expected SLVERR",
                          what,
                          op.name(),
                          op.rresp[0].name()
                          ));
        else if (returned !== stored_value)
          env.model.error($sformatf(
                          "atomic beside the bad word of %s: R returned 0x%0h, stored 0x%0h",
                          what,
                          returned,
                          stored_value
                          ));
      end
      regs.saw_ue(line);
      regs.check({"atomic beside the bad word of ", what});

      // nothing of the line was written
      env.read_line(port, line, 1, op);
      expect_resp(env, op, AxiRespSlvErr, {"read after the aborted atomic on ", what});
      regs.saw_ue(line);
      regs.check({"read after the aborted atomic on ", what});

      if (clean) ecc_snoop_dirty(env, regs, line, data ^ flips, {"the aborted atomic on ", what});
    end
    env.finish();
  endtask

  // ===========================================================================
  // Double-bit errors leaving for the host
  // ===========================================================================
  // The host now holds the stored data, which is the line's value from here on
  static task automatic ecc_sent_to_host(tb_env env, line_addr_t line, line_t stored);
    env.model.ecc_flips.delete(line);
    env.model.write_now(line, stored, '1);
  endtask

  static task automatic t_ecc_double_snoop(tb_env env);
    h2d_snp_opcode_e snoops[3] = '{SnpData, SnpInv, SnpCur};
    ecc_regs         regs = new(env);
    start_up(env);
    regs.set_enable(2'b11);
    for (int i = 0; i < 12; i++) begin
      int         bank = i % 4;
      int         way = ecc_way(i + 3);
      int         port = port_of(env, i);
      line_addr_t line = line_at(env, bank, 6 + i / 4, 900 + i);
      line_t      data = tb_rand::line();
      int         word = int'(tb_rand::below(EccWords));
      int         bits[$];
      int         first;
      int         second;
      line_t      flips;
      mesi_e      final_state;
      host_txn    t;
      eng_op      op;
      string      what;
      ecc_two_bits(i % 3, first, second);
      bits = '{first, second};
      what = $sformatf("%s of line 0x%0h way %0d with bits %0d and %0d of word %0d flipped",
                       snoops[i%3].name(), line, way, first, second, word);
      ecc_place(env, port, line, way, data);
      ecc_flip(env, line, way, word, bits, flips);
      env.model.ecc_flips[line] = flips;

      t = env.host.snoop(line, snoops[i%3]);
      env.model.snoop_final(snoops[i%3], MesiM, final_state);
      expect_snoop(env, t, MesiM, final_state, 1, what);
      if (!t.got_data) env.model.error($sformatf("%s: no forwarded data", what));
      else if (t.data.data !== (data ^ flips))
        env.model.error($sformatf(
                        "%s: forwarded data differs from the stored data in bits %s",
                        what,
                        hex_line(
                            t.data.data ^ data ^ flips
                        )
                        ));
      regs.saw_ue(line);
      regs.check(what);
      ecc_sent_to_host(env, line, data ^ flips);

      // after SnpInv the line comes back from the host unmarked
      if (snoops[i%3] == SnpInv) begin
        env.read_line(port, line, 1, op);
        expect_resp(env, op, AxiRespOkay, {"read from the host after ", what});
        regs.check({"read from the host after ", what});
      end
    end
    env.finish();
  endtask

  static task automatic t_ecc_double_evict(tb_env env);
    ecc_regs regs = new(env);
    start_up(env);
    regs.set_enable(2'b11);
    for (int i = 0; i < 12; i++) begin
      int         bank = i % 4;
      int         way = ecc_way(i + 4);
      int         port = port_of(env, i);
      line_addr_t line = line_at(env, bank, 9 + i / 4, 1100 + i);
      line_t      data = tb_rand::line();
      int         word = int'(tb_rand::below(EccWords));
      int         bits[$];
      int         first;
      int         second;
      line_t      flips;
      longint     from;
      pin_req     ev;
      eng_op      op;
      string      what;
      bit         by_flush = (i % 3 == 2);
      ecc_two_bits(i % 3, first, second);
      bits = '{first, second};
      what = $sformatf("eviction by %s of line 0x%0h way %0d with bits %0d and %0d of word %0d flipped",
                       by_flush ? "FlushAddr" : "a miss", line, way, first, second, word);
      ecc_place(env, port, line, way, data);
      ecc_flip(env, line, way, word, bits, flips);
      env.model.ecc_flips[line] = flips;

      from = env.cycle;
      if (by_flush) begin
        longint last_busy;
        longint done_at;
        env.start_flush(FlushAddr, 0, line);
        env.wait_flush(last_busy, done_at);
      end else begin
        ecc_place(env, port, line_at(env, bank, 9 + i / 4, 1200 + i), way, tb_rand::line());
      end
      env.wait_quiet();
      ev = last_req(env, line, D2hDirtyEvict);
      if (reqs_on(env, line, from, D2hDirtyEvict) != 1 || ev == null)
        env.model.error($sformatf(
                        "%s: %0d DirtyEvict", what, reqs_on(env, line, from, D2hDirtyEvict)));
      else if (!ev.pull_data_seen || ev.pull_stale)
        env.model.error(
            $sformatf("%s: pull data seen %0b stale %0b", what, ev.pull_data_seen, ev.pull_stale));
      if (env.host.host_value(line) !== (data ^ flips))
        env.model.error($sformatf(
                        "%s: host memory differs from the stored data in bits %s",
                        what,
                        hex_line(
                            env.host.host_value(line) ^ data ^ flips
                        )
                        ));
      regs.saw_ue(line);
      regs.check(what);
      ecc_sent_to_host(env, line, data ^ flips);

      env.read_line(port, line, 1, op);
      expect_resp(env, op, AxiRespOkay, {"read from the host after ", what});
      regs.check({"read from the host after ", what});
    end
    env.finish();
  endtask

  // ===========================================================================
  // Eviction counters
  // ===========================================================================
  // Two partitions share way 0 only, so each miss of one takes the way from a
  // dirty line of the other, which counts for the line's owner
  static task automatic t_evict_counter_owner(tb_env env);
    int     part_a = part_of(env, 2);
    int     part_b = part_of(env, 3);
    int     port_a = port_of(env, 0);
    int     port_b = port_of(env, 1);
    int     expect_evictions[8] = '{default: 0};
    longint from;
    eng_op  op;
    start_up(env);
    if (part_a == part_b || port_a == port_b) begin
      env.model.error("evict_counter_owner needs two ports and two partitions");
      env.finish();
    end
    env.set_port_part(port_a, part_a);
    env.set_port_part(port_b, part_b);
    env.set_way_mask(part_a, 8'h01);
    env.set_way_mask(part_b, 8'h01);

    for (int k = 0; k < 5; k++) begin
      bit         b_first = (k < 3);
      int         owner_port = b_first ? port_b : port_a;
      int         taker_port = b_first ? port_a : port_b;
      line_addr_t victim = line_at(env, k % 4, 20 + k, 1500 + k);
      line_addr_t taker = line_at(env, k % 4, 20 + k, 1600 + k);
      from = env.cycle;
      env.write_bytes(owner_port, victim, tb_rand::line(), '1, 1, op);
      expect_resp(env, op, AxiRespOkay, "write of the owner's line");
      env.write_bytes(taker_port, taker, tb_rand::line(), '1, 1, op);
      expect_resp(env, op, AxiRespOkay, "write that takes the owner's way");
      env.wait_quiet();
      if (reqs_on(env, victim, from, D2hDirtyEvict) != 1)
        env.model.error($sformatf(
                        "line 0x%0h of port %0d: %0d DirtyEvict after port %0d's miss in its set",
                        victim,
                        owner_port,
                        reqs_on(
                            env, victim, from, D2hDirtyEvict
                        ),
                        taker_port
                        ));
      expect_evictions[b_first?part_b : part_a]++;
    end

    for (int n = 0; n < int'(env.cfg.num_partitions); n++) begin
      longint value;
      env.read_counter(n, CountEvictions, value);
      if (value != longint'(expect_evictions[n]))
        env.model.error(
            $sformatf(
            "partition %0d evictions counter %0d, expected %0d", n, value, expect_evictions[n]));
    end
    env.finish();
  endtask

  // ===========================================================================
  // Selection
  // ===========================================================================
  static task automatic run_ecc_test(string name, tb_env env, output bit found);
    found = 1;
    case (name)
      "ecc_single":       t_ecc_single(env);
      "ecc_double_read":  t_ecc_double_read(env);
      "ecc_double_write": t_ecc_double_write(env);
      "ecc_double_atomic": t_ecc_double_atomic(env);
      "ecc_double_snoop": t_ecc_double_snoop(env);
      "ecc_double_evict": t_ecc_double_evict(env);
      "ecc_double_write_beside": t_ecc_double_write_beside(env);
      "ecc_double_atomic_beside": t_ecc_double_atomic_beside(env);
      "evict_counter_owner": t_evict_counter_owner(env);
      default: found = 0;
    endcase
  endtask

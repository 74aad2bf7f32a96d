// -----------------------------------------------------------------------------
// tb_data.sv : data banks against a line and ECC reference model
// -----------------------------------------------------------------------------
// Model indices are plain ints, so their upper bits go unused
/* verilator lint_off UNUSEDSIGNAL */
module tb_data
  import dh_pkg::*;
  import amo_model_pkg::*;
#(
    parameter int unsigned CapacityKib = DefaultCapacityKib
);

  // ===========================================================================
  // Setup
  // ===========================================================================
  localparam int unsigned SetsPerBank = sets_per_bank(CapacityKib);
  localparam int unsigned SetWidth = $clog2(SetsPerBank);
  localparam int unsigned ActiveSets = 4;
  localparam int unsigned NumCycles = 60000;
  localparam int unsigned ResetCycle = 30000;
  localparam int unsigned WatchdogLimit = NumCycles + 1000;
  localparam int unsigned Ring = 16;
  localparam int unsigned PickLead = 2;
  localparam int unsigned OutLatency = 4;
  localparam int unsigned WriteLatency = 5;
  localparam int unsigned NumWords = LineWidth / 64;
  localparam int unsigned RingWidth = $clog2(Ring);

  typedef struct {
    bit         valid;
    data_op_t   op;
    line_data_t wdata;
    line_strb_t wstrb;
  } sched_t;

  typedef struct {
    bit          valid;
    string       what;
    bit          cpl_valid;
    port_cpl_t   cpl;
    bit          cpl_line_valid;
    line_data_t  cpl_line;
    bit          evict_valid;
    evict_line_t evict;
    line_data_t  evict_data;
    line_strb_t  evict_strb;
    bit          ce;
    bit          ue;
    line_addr_t  addr;
  } expect_t;

  logic        clk;
  logic        rst_n;
  line_data_t  arb_data_wdata_i      [NumBanks];
  line_strb_t  arb_data_wstrb_i      [NumBanks];
  data_op_t    tag_data_op_t2        [NumBanks];
  fill_write_t mshr_data_fill_f2     [NumBanks];
  line_data_t  mshr_data_fill_line_f2[NumBanks];
  port_cpl_t   data_port_cpl_d4      [NumBanks];
  line_data_t  data_port_line_d4     [NumBanks];
  evict_line_t data_evict_line_d4    [NumBanks];
  line_data_t  data_evict_data_d4    [NumBanks];
  line_strb_t  data_evict_strb_d4    [NumBanks];
  ecc_event_t  data_csr_ecc_d4       [NumBanks];

  dh_data #(
      .CapacityKib(CapacityKib)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .arb_data_wdata_i      (arb_data_wdata_i),
      .arb_data_wstrb_i      (arb_data_wstrb_i),
      .tag_data_op_t2        (tag_data_op_t2),
      .mshr_data_fill_f2     (mshr_data_fill_f2),
      .mshr_data_fill_line_f2(mshr_data_fill_line_f2),
      .data_port_cpl_d4      (data_port_cpl_d4),
      .data_port_line_d4     (data_port_line_d4),
      .data_evict_line_d4    (data_evict_line_d4),
      .data_evict_data_d4    (data_evict_data_d4),
      .data_evict_strb_d4    (data_evict_strb_d4),
      .data_csr_ecc_d4       (data_csr_ecc_d4)
  );

  // ===========================================================================
  // Clock and watchdog
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned watchdog;

  always @(posedge clk) begin
    watchdog <= watchdog + 1;
    if (watchdog > WatchdogLimit) begin
      $fatal(1, "watchdog: %0d cycles", watchdog);
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Each line holds its true data and the code-word bits flipped since it was
  // last written (data bits 0..511, check bits 512..575 in RAM order).
  line_data_t                       mem       [NumBanks][ SetsPerBank] [NumWays];
  logic        [CodedLineWidth-1:0] flips     [NumBanks][ SetsPerBank] [NumWays];
  bit                               known     [NumBanks][ SetsPerBank] [NumWays];
  int                               busy_until[NumBanks][ SetsPerBank] [NumWays];
  bit                               reserved  [NumBanks][NumWayGroups] [   Ring];
  sched_t                           sched     [NumBanks][        Ring];
  expect_t                          expects   [NumBanks][        Ring];
  int                               now;
  bit                               eager;

  int unsigned                      count     [string];

  function automatic logic [RingWidth-1:0] slot(int cycle);
    return RingWidth'(cycle % Ring);
  endfunction

  function automatic int unsigned word_flips(logic [CodedLineWidth-1:0] mask, int word);
    return $countones(mask[word*64+:64]) + $countones(mask[LineWidth+word*8+:8]);
  endfunction

  // What a read returns: single flips corrected, double flips left in place
  task automatic model_read(input int bank, input int set, input int way, output line_data_t line,
                            output bit ce, output bit ue);
    logic [CodedLineWidth-1:0] mask;
    mask = flips[bank][set][way];
    line = mem[bank][set][way];
    ce   = 1'b0;
    ue   = 1'b0;
    for (int word = 0; word < NumWords; word++) begin
      case (word_flips(
          mask, word
      ))
        0: ;
        1: ce = 1'b1;
        default: begin
          ue = 1'b1;
          line[word*64+:64] ^= mask[word*64+:64];
        end
      endcase
    end
  endtask

  task automatic model_write(input int bank, input int set, input int way, input line_data_t line);
    mem[bank][set][way]   = line;
    flips[bank][set][way] = '0;
    known[bank][set][way] = 1'b1;
  endtask

  // ===========================================================================
  // Error injection through the RAM model backdoor
  // ===========================================================================
  task automatic backdoor_flip(int bank, int group, logic [SetWidth+1:0] ram_addr, int bit_index);
    logic [$clog2(CodedLineWidth)-1:0] position;
    position = ($clog2(CodedLineWidth))'(bit_index);
    case ({
      bank[1:0], group[0]
    })
      3'b000:
      u_dut.gen_bank[0].u_bank.gen_group[0].u_ram.gen_flop.backdoor_flip(ram_addr, position);
      3'b001:
      u_dut.gen_bank[0].u_bank.gen_group[1].u_ram.gen_flop.backdoor_flip(ram_addr, position);
      3'b010:
      u_dut.gen_bank[1].u_bank.gen_group[0].u_ram.gen_flop.backdoor_flip(ram_addr, position);
      3'b011:
      u_dut.gen_bank[1].u_bank.gen_group[1].u_ram.gen_flop.backdoor_flip(ram_addr, position);
      3'b100:
      u_dut.gen_bank[2].u_bank.gen_group[0].u_ram.gen_flop.backdoor_flip(ram_addr, position);
      3'b101:
      u_dut.gen_bank[2].u_bank.gen_group[1].u_ram.gen_flop.backdoor_flip(ram_addr, position);
      3'b110:
      u_dut.gen_bank[3].u_bank.gen_group[0].u_ram.gen_flop.backdoor_flip(ram_addr, position);
      default:
      u_dut.gen_bank[3].u_bank.gen_group[1].u_ram.gen_flop.backdoor_flip(ram_addr, position);
    endcase
  endtask

  // Flip one code-word bit of an idle line, keeping at most two per word
  task automatic inject(int bank);
    int set;
    int way;
    int word;
    int bit_index;
    int position;
    int total;
    int first_position;
    logic [CodedLineWidth-1:0] mask;
    set = random_set();
    way = $urandom_range(0, NumWays - 1);
    if (!known[bank][set][way] || (busy_until[bank][set][way] >= now)) begin
      return;
    end
    word           = $urandom_range(0, NumWords - 1);
    total          = $urandom_range(1, 2);
    first_position = -1;
    for (int attempt = 0; (attempt < 8) && (total > 0); attempt++) begin
      mask      = flips[bank][set][way];
      bit_index = $urandom_range(0, 71);
      position  = (bit_index < 64) ? word * 64 + bit_index : LineWidth + word * 8 + bit_index - 64;
      // The backdoor writes take effect together, so one bit is flipped once
      if (((word_flips(mask, word) < 2) || mask[position]) && (position != first_position)) begin
        first_position = position;
        backdoor_flip(bank, way / WaysPerGroup, {set[SetWidth-1:0], way[1:0]}, position);
        flips[bank][set][way][position] ^= 1'b1;
        count["inject"]++;
        total--;
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic line_strb_t random_strb();
    line_strb_t strb;
    case ($urandom_range(
        0, 9
    ))
      0: strb = '0;
      1: strb = '1;
      2: begin
        int first = $urandom_range(0, LineBytes - 1);
        int last = $urandom_range(first, LineBytes - 1);
        strb = '0;
        for (int index = first; index <= last; index++) begin
          strb[index] = 1'b1;
        end
      end
      default: strb = {$urandom(), $urandom()};
    endcase
    return strb;
  endfunction

  // Mostly a few sets, so that lines are reused, and now and then any set
  function automatic int random_set();
    if ($urandom_range(0, 9) == 0) begin
      return $urandom_range(0, SetsPerBank - 1);
    end
    return $urandom_range(0, ActiveSets - 1);
  endfunction

  function automatic data_kind_e random_kind();
    int pick = $urandom_range(0, 99);
    if (pick < 22) return DataReadPort;
    if (pick < 32) return DataWriteFull;
    if (pick < 50) return DataWriteRmw;
    if (pick < 68) return DataAtomic;
    if (pick < 80) return DataVictim;
    if (pick < 90) return DataSnoop;
    return DataPull;
  endfunction

  function automatic bit group_free(int bank, int group, int cycle);
    return !reserved[bank][group][slot(cycle)];
  endfunction

  // Pick an op for T2 = now + PickLead and present its write data at I
  task automatic pick(int bank);
    sched_t     entry;
    data_op_t   op;
    data_kind_e kind;
    int         set;
    int         way;
    int         group;
    int         t2;
    bit         rmw;
    line_data_t old_line;
    bit         unused_ce;
    bit         unused_ue;

    t2                          = now + PickLead;
    arb_data_wdata_i[bank]      = random_line();
    arb_data_wstrb_i[bank]      = {$urandom(), $urandom()};
    sched[bank][slot(t2)].valid = 1'b0;
    if (!eager && ($urandom_range(0, 9) < 3)) begin
      return;
    end

    kind  = random_kind();
    set   = random_set();
    way   = $urandom_range(0, NumWays - 1);
    group = way / WaysPerGroup;
    rmw   = (kind == DataWriteRmw) || (kind == DataAtomic);

    if (kind != DataPull) begin
      if (!known[bank][set][way] && (kind != DataWriteFull)) return;
      if (busy_until[bank][set][way] >= t2) return;
      if (!group_free(bank, group, t2)) return;
      if (rmw && !group_free(bank, group, t2 + WriteLatency)) return;
      reserved[bank][group][slot(t2)] = 1'b1;
      if (rmw) begin
        reserved[bank][group][slot(t2+WriteLatency)] = 1'b1;
        busy_until[bank][set][way]                   = t2 + WriteLatency;
      end
    end

    op          = data_op_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    op.valid    = 1'b1;
    op.kind     = kind;
    op.set      = set_idx_t'(set);
    op.way      = way_idx_t'(way);
    op.victim   = 1'b0;
    entry.wstrb = random_strb();
    entry.wdata = random_line();
    case (kind)
      DataWriteFull: entry.wstrb = '1;
      DataAtomic: begin
        op.amo = random_op();
        model_read(bank, set, way, old_line, unused_ce, unused_ue);
        bias_compare(op.amo.kind, op.amo.size, op.amo.offset, old_line, entry.wdata);
      end
      DataVictim: begin
        if ($urandom_range(0, 1) == 1) begin
          op.victim       = 1'b1;
          op.victim_evict = evict_idx_t'($urandom());
        end
      end
      default:       ;
    endcase
    entry.valid            = 1'b1;
    entry.op               = op;
    sched[bank][slot(t2)]  = entry;

    arb_data_wdata_i[bank] = entry.wdata;
    arb_data_wstrb_i[bank] = entry.wstrb;
  endtask

  // Drive the op whose T2 is now and predict its D4 outputs
  task automatic issue(int bank);
    sched_t      entry;
    data_op_t    op;
    expect_t     want;
    int          set;
    int          way;
    line_data_t  line;
    bit          ce;
    bit          ue;
    amo_result_t amo;

    entry                        = sched[bank][slot(now)];
    sched[bank][slot(now)].valid = 1'b0;
    want                         = '{default: '0};
    if (!entry.valid) begin
      tag_data_op_t2[bank] = data_op_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      tag_data_op_t2[bank].valid = 1'b0;
      expects[bank][slot(now+OutLatency)] = want;
      return;
    end

    op                   = entry.op;
    set                  = int'(op.set);
    way                  = int'(op.way);
    tag_data_op_t2[bank] = op;

    want.valid           = 1'b1;
    want.what            = op.kind.name();
    want.addr            = op.addr;
    ce                   = 1'b0;
    ue                   = 1'b0;
    line                 = '0;
    if (op.kind inside {DataReadPort, DataWriteRmw, DataAtomic, DataVictim, DataSnoop}) begin
      model_read(bank, set, way, line, ce, ue);
      want.ce = ce;
      want.ue = ue;
      if (ce) count["read_ce"]++;
      if (ue) count["read_ue"]++;
    end

    want.cpl.valid    = 1'b1;
    want.cpl.port     = op.port;
    want.cpl.slot     = op.slot;
    want.cpl.resp     = ue ? AxiRespSlvErr : AxiRespOkay;
    want.cpl.has_data = 1'b0;
    case (op.kind)
      DataReadPort: begin
        want.cpl_valid      = 1'b1;
        want.cpl.has_data   = 1'b1;
        want.cpl_line_valid = 1'b1;
        want.cpl_line       = line;
      end
      DataWriteFull: begin
        want.cpl_valid = 1'b1;
        model_write(bank, set, way, entry.wdata);
      end
      DataWriteRmw: begin
        want.cpl_valid = 1'b1;
        if (ue) begin
          count["rmw_abort"]++;
        end else begin
          for (int index = 0; index < LineBytes; index++) begin
            if (entry.wstrb[index]) begin
              line[index*8+:8] = entry.wdata[index*8+:8];
            end
          end
          model_write(bank, set, way, line);
        end
      end
      DataAtomic: begin
        want.cpl_valid = 1'b1;
        if (op.amo.kind != AmoStore) begin
          want.cpl.has_data   = 1'b1;
          want.cpl_line_valid = 1'b1;
          want.cpl_line       = line;
        end
        amo = amo_apply(op.amo, line, entry.wdata);
        if (ue) begin
          count["atomic_abort"]++;
        end else if (amo.written) begin
          model_write(bank, set, way, amo.new_line);
        end else begin
          count["compare_fail"]++;
        end
      end
      DataVictim, DataSnoop: begin
        want.evict_valid = 1'b1;
        want.evict.valid = 1'b1;
        want.evict.kind  = (op.kind == DataSnoop) ? EvictLineSnoop : EvictLineVictim;
        want.evict.evict = op.victim ? op.victim_evict : op.evict;
        want.evict.uqid  = op.uqid;
        want.evict_data  = line;
        want.evict_strb  = '1;
      end
      default: begin
        want.evict_valid = 1'b1;
        want.evict.valid = 1'b1;
        want.evict.kind  = EvictLinePull;
        want.evict.pull  = op.pull;
        want.evict_data  = entry.wdata;
        want.evict_strb  = entry.wstrb;
      end
    endcase
    count[op.kind.name()]++;
    expects[bank][slot(now+OutLatency)] = want;
  endtask

  // Fill lane write at F2 = now
  task automatic fill(int bank);
    int         set;
    int         way;
    int         group;
    line_data_t line;
    mshr_data_fill_f2[bank]       = fill_write_t'($urandom());
    mshr_data_fill_f2[bank].valid = 1'b0;
    mshr_data_fill_line_f2[bank]  = random_line();
    if (!eager && ($urandom_range(0, 9) >= 2)) begin
      return;
    end
    set   = random_set();
    way   = $urandom_range(0, NumWays - 1);
    group = way / WaysPerGroup;
    if ((busy_until[bank][set][way] >= now) || !group_free(bank, group, now)) begin
      return;
    end
    reserved[bank][group][slot(now)] = 1'b1;
    line                             = random_line();
    mshr_data_fill_f2[bank].valid    = 1'b1;
    mshr_data_fill_f2[bank].set      = set_idx_t'(set);
    mshr_data_fill_f2[bank].way      = way_idx_t'(way);
    mshr_data_fill_line_f2[bank]     = line;
    model_write(bank, set, way, line);
    count["fill"]++;
  endtask

  // ===========================================================================
  // Check
  // ===========================================================================
  task automatic check(int bank);
    expect_t want;
    want                           = expects[bank][slot(now)];
    expects[bank][slot(now)].valid = 1'b0;
    if (!want.valid || !want.cpl_valid) begin
      if (data_port_cpl_d4[bank].valid) begin
        $fatal(1, "bank %0d cycle %0d: completion without an op", bank, now);
      end
    end else begin
      if ((data_port_cpl_d4[bank] !== want.cpl)) begin
        $fatal(1, "bank %0d cycle %0d %s: completion %p, expected %p", bank, now, want.what,
               data_port_cpl_d4[bank], want.cpl);
      end
      if (want.cpl_line_valid && (data_port_line_d4[bank] !== want.cpl_line)) begin
        $fatal(1, "bank %0d cycle %0d %s: line\n  got  %h\n  want %h", bank, now, want.what,
               data_port_line_d4[bank], want.cpl_line);
      end
    end

    if (!want.valid || !want.evict_valid) begin
      if (data_evict_line_d4[bank].valid) begin
        $fatal(1, "bank %0d cycle %0d: eviction line without an op", bank, now);
      end
    end else begin
      if ((data_evict_line_d4[bank].kind !== want.evict.kind) ||
          (data_evict_line_d4[bank].valid !== 1'b1) ||
          ((want.evict.kind == EvictLinePull) && (data_evict_line_d4[bank].pull !== want.evict.pull)) ||
          ((want.evict.kind == EvictLineVictim) &&
           (data_evict_line_d4[bank].evict !== want.evict.evict)) ||
          ((want.evict.kind == EvictLineSnoop) && (data_evict_line_d4[bank].uqid !== want.evict.uqid))) begin
        $fatal(1, "bank %0d cycle %0d %s: eviction %p, expected %p", bank, now, want.what,
               data_evict_line_d4[bank], want.evict);
      end
      if (data_evict_data_d4[bank] !== want.evict_data) begin
        $fatal(1, "bank %0d cycle %0d %s: eviction data\n  got  %h\n  want %h", bank, now,
               want.what, data_evict_data_d4[bank], want.evict_data);
      end
      if (data_evict_strb_d4[bank] !== want.evict_strb) begin
        $fatal(1, "bank %0d cycle %0d %s: eviction strobes %h, expected %h", bank, now, want.what,
               data_evict_strb_d4[bank], want.evict_strb);
      end
    end

    if ((data_csr_ecc_d4[bank].ce !== (want.valid && want.ce)) ||
        (data_csr_ecc_d4[bank].ue !== (want.valid && want.ue))) begin
      $fatal(1, "bank %0d cycle %0d %s: ecc event ce %0b ue %0b, expected %0b %0b", bank, now,
             want.what, data_csr_ecc_d4[bank].ce, data_csr_ecc_d4[bank].ue, want.ce, want.ue);
    end
    if (want.valid && (want.ce || want.ue) && (data_csr_ecc_d4[bank].addr !== want.addr)) begin
      $fatal(1, "bank %0d cycle %0d %s: ecc address %h, expected %h", bank, now, want.what,
             data_csr_ecc_d4[bank].addr, want.addr);
    end
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // Ops in flight are lost. A line whose read-modify-write had not reached
  // D5 may or may not have been written, so the model forgets it.
  task automatic forget_in_flight();
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int set = 0; set < SetsPerBank; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          if (busy_until[bank][set][way] >= now - WriteLatency) begin
            known[bank][set][way]      = 1'b0;
            busy_until[bank][set][way] = -1;
          end
        end
      end
      for (int entry = 0; entry < Ring; entry++) begin
        sched[bank][entry].valid   = 1'b0;
        expects[bank][entry].valid = 1'b0;
        for (int group = 0; group < NumWayGroups; group++) begin
          reserved[bank][group][entry] = 1'b0;
        end
      end
    end
  endtask

  task automatic idle_inputs();
    for (int bank = 0; bank < NumBanks; bank++) begin
      tag_data_op_t2[bank]         = '0;
      mshr_data_fill_f2[bank]      = '0;
      arb_data_wdata_i[bank]       = '0;
      arb_data_wstrb_i[bank]       = '0;
      mshr_data_fill_line_f2[bank] = '0;
    end
  endtask

  task automatic check_quiet();
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (data_port_cpl_d4[bank].valid || data_evict_line_d4[bank].valid ||
          data_csr_ecc_d4[bank].ce || data_csr_ecc_d4[bank].ue) begin
        $fatal(1, "bank %0d cycle %0d: output during reset", bank, now);
      end
    end
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================
  initial begin
    void'($urandom(32'hda7a_0001));
    now   = 0;
    eager = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int set = 0; set < SetsPerBank; set++) begin
        for (int way = 0; way < NumWays; way++) begin
          known[bank][set][way]      = 1'b0;
          busy_until[bank][set][way] = -1;
          flips[bank][set][way]      = '0;
        end
      end
    end
    forget_in_flight();
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (now = 0; now < NumCycles; now++) begin
      @(negedge clk);

      if (now == ResetCycle) begin
        rst_n = 1'b0;
        forget_in_flight();
        idle_inputs();
        repeat (3) begin
          @(negedge clk);
          check_quiet();
        end
        rst_n = 1'b1;
        count["reset"]++;
      end

      // Accesses in the first cycle after reset
      eager = (now == ResetCycle);

      for (int bank = 0; bank < NumBanks; bank++) begin
        check(bank);
        for (int group = 0; group < NumWayGroups; group++) begin
          reserved[bank][group][slot(now+Ring-1)] = 1'b0;
        end
        if ($urandom_range(0, 99) < 3) begin
          inject(bank);
        end
        issue(bank);
        fill(bank);
        pick(bank);
      end
    end

    // Every case must have been exercised
    begin
      automatic
      string
      needed[] = '{
          "DataReadPort",
          "DataWriteFull",
          "DataWriteRmw",
          "DataAtomic",
          "DataVictim",
          "DataSnoop",
          "DataPull",
          "fill",
          "inject",
          "read_ce",
          "read_ue",
          "rmw_abort",
          "atomic_abort",
          "compare_fail",
          "reset"
      };
      foreach (needed[index]) begin
        if (!count.exists(needed[index])) begin
          $fatal(1, "case not exercised: %s", needed[index]);
        end
      end
    end
    foreach (count[name]) begin
      $display("%-14s %0d", name, count[name]);
    end
    $display("TEST PASSED data");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// -----------------------------------------------------------------------------
// dh_port.sv : AXI5 engine port, bursts to line requests
// -----------------------------------------------------------------------------
module dh_port
  import dh_pkg::*;
  import dh_port_pkg::*;
#(
    parameter int unsigned PortIndex = 0
) (
    input  logic           clk,
    input  logic           rst_n,
    // AXI5 subordinate
    input  logic           eng_awvalid,
    output logic           eng_awready,
    input  axi_aw_t        eng_aw,
    input  logic           eng_wvalid,
    output logic           eng_wready,
    input  axi_w_t         eng_w,
    output logic           eng_bvalid,
    input  logic           eng_bready,
    output axi_b_t         eng_b,
    input  logic           eng_arvalid,
    output logic           eng_arready,
    input  axi_ar_t        eng_ar,
    output logic           eng_rvalid,
    input  logic           eng_rready,
    output axi_r_t         eng_r,
    // line requests
    output logic           port_arb_req_valid,
    output port_req_t      port_arb_req,
    output line_data_t     port_arb_req_wdata,
    output line_strb_t     port_arb_req_wstrb,
    input  logic           arb_port_req_ready,
    // outcomes, completions and wake-ups
    input  outcome_t       tag_outcome_t3     [NumBanks],
    input  port_cpl_t      data_port_cpl_d4   [NumBanks],
    input  line_data_t     data_port_line_d4  [NumBanks],
    input  port_cpl_t      mshr_port_cpl,
    input  line_data_t     mshr_port_cpl_line,
    output port_credit_t   port_mshr_cpl_credit,
    input  trk_wake_t      mshr_port_wake,
    input  merge_wake_t    mshr_port_merge_wake,
    output merge_back_t    port_mshr_back,
    input  trk_release_t   mshr_rel_trk       [NumBanks],
    input  evict_release_t evict_rel,
    input  logic           csr_port_flush_done,
    // reserve head and held R, to dh_tag
    output port_head_t     port_tag_head
);

  localparam port_idx_t PortId = port_idx_t'(PortIndex);

  // ===========================================================================
  // Out of reset
  // ===========================================================================
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Data completion of this port
  // ===========================================================================
  logic       data_cpl_valid;
  port_cpl_t  data_cpl;
  line_data_t data_line;

  always_comb begin
    data_cpl_valid = 1'b0;
    data_cpl       = '0;
    data_line      = data_port_line_d4[0];
    for (int b = int'(NumBanks) - 1; b >= 0; b--) begin
      if (data_port_cpl_d4[b].valid && (data_port_cpl_d4[b].port == PortId)) begin
        data_cpl_valid = 1'b1;
        data_cpl       = data_port_cpl_d4[b];
        data_line      = data_port_line_d4[b];
      end
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================
  logic                      table_room;
  logic                      table_rd_ok;
  port_slot_t                table_rd_idx;
  logic                      table_rd_keep;
  logic                      table_wr_ok;
  port_slot_t                table_wr_idx;
  logic                      rd_alloc_valid;
  ent_alloc_t                rd_alloc;
  logic                      rd_burst_new;
  lines_part_t               rd_part_new;
  burst_lines_t              rd_lines_last;
  logic                      wr_alloc_valid;
  ent_alloc_t                wr_alloc;
  logic                      wr_alloc_want;
  logic                      wr_burst_new;
  lines_part_t               wr_part_new;
  burst_lines_t              wr_lines_last;
  wr_finish_t                wr_finish;
  logic                      ram_we;
  port_slot_t                ram_waddr;
  logic       [RamWidth-1:0] ram_wdata;
  logic       [RamWidth-1:0] ram_wmask;
  logic                      ram_re;
  port_slot_t                ram_raddr;
  logic       [RamWidth-1:0] ram_rdata;
  logic                      r_take;
  r_start_t                  r_start;
  logic                      r_line_done;
  port_slot_t                r_line_idx;
  logic                      r_held_valid;
  port_slot_t                r_held_idx;
  logic                      b_take;
  b_start_t                  b_start;
  logic                      b_held_valid;
  port_slot_t                b_held_idx;
  burst_lines_t              b_sent_lines;
  logic                      slot_data_we;
  ret_slot_t                 slot_data_idx;
  logic                      slot_mshr_we;
  ret_slot_t                 slot_mshr_idx;
  entry_vec_t                table_head_vec;
  entry_vec_t                table_complete_vec;

  dh_port_rd u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .eng_arvalid   (eng_arvalid),
      .eng_ar        (eng_ar),
      .eng_arready   (eng_arready),
      .table_room    (table_room),
      .table_rd_ok   (table_rd_ok),
      .table_rd_idx  (table_rd_idx),
      .table_rd_keep (table_rd_keep),
      .rd_alloc_valid(rd_alloc_valid),
      .rd_alloc      (rd_alloc),
      .rd_burst_new  (rd_burst_new),
      .rd_part_new   (rd_part_new),
      .rd_lines_last (rd_lines_last)
  );

  dh_port_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .alive         (alive_q),
      .eng_awvalid   (eng_awvalid),
      .eng_aw        (eng_aw),
      .eng_awready   (eng_awready),
      .eng_wvalid    (eng_wvalid),
      .eng_w         (eng_w),
      .eng_wready    (eng_wready),
      .table_room    (table_room),
      .table_wr_ok   (table_wr_ok),
      .table_wr_idx  (table_wr_idx),
      .wr_burst_new  (wr_burst_new),
      .wr_part_new   (wr_part_new),
      .wr_lines_last (wr_lines_last),
      .wr_alloc_valid(wr_alloc_valid),
      .wr_alloc      (wr_alloc),
      .wr_alloc_want (wr_alloc_want),
      .wr_finish     (wr_finish),
      .ram_we        (ram_we),
      .ram_waddr     (ram_waddr),
      .ram_wdata     (ram_wdata),
      .ram_wmask     (ram_wmask)
  );

  dh_port_table #(
      .PortIndex(PortIndex)
  ) u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .alive              (alive_q),
      .table_room         (table_room),
      .table_rd_ok        (table_rd_ok),
      .table_rd_idx       (table_rd_idx),
      .table_rd_keep      (table_rd_keep),
      .table_wr_ok        (table_wr_ok),
      .table_wr_idx       (table_wr_idx),
      .rd_alloc_valid     (rd_alloc_valid),
      .rd_alloc           (rd_alloc),
      .wr_alloc_valid     (wr_alloc_valid),
      .wr_alloc           (wr_alloc),
      .wr_alloc_want      (wr_alloc_want),
      .wr_finish          (wr_finish),
      .rd_burst_new       (rd_burst_new),
      .wr_burst_new       (wr_burst_new),
      .rd_part_new        (rd_part_new),
      .wr_part_new        (wr_part_new),
      .rd_lines_last      (rd_lines_last),
      .wr_lines_last      (wr_lines_last),
      .port_arb_req_valid (port_arb_req_valid),
      .port_arb_req       (port_arb_req),
      .arb_port_req_ready (arb_port_req_ready),
      .ram_re             (ram_re),
      .ram_raddr          (ram_raddr),
      .tag_outcome_t3     (tag_outcome_t3),
      .data_cpl_valid     (data_cpl_valid),
      .data_cpl           (data_cpl),
      .mshr_port_cpl      (mshr_port_cpl),
      .port_mshr_cpl_credit(port_mshr_cpl_credit),
      .mshr_port_wake     (mshr_port_wake),
      .mshr_port_merge_wake(mshr_port_merge_wake),
      .port_mshr_back     (port_mshr_back),
      .mshr_rel_trk       (mshr_rel_trk),
      .evict_rel          (evict_rel),
      .csr_port_flush_done(csr_port_flush_done),
      .r_take             (r_take),
      .r_start            (r_start),
      .r_line_done        (r_line_done),
      .r_line_idx         (r_line_idx),
      .r_held_valid       (r_held_valid),
      .r_held_idx         (r_held_idx),
      .b_take             (b_take),
      .b_start            (b_start),
      .b_held_valid       (b_held_valid),
      .b_held_idx         (b_held_idx),
      .b_sent_lines       (b_sent_lines),
      .slot_data_we       (slot_data_we),
      .slot_data_idx      (slot_data_idx),
      .slot_mshr_we       (slot_mshr_we),
      .slot_mshr_idx      (slot_mshr_idx),
      .table_head_vec     (table_head_vec),
      .table_complete_vec (table_complete_vec)
  );

  dh_port_rsp u_rsp (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_data_we (slot_data_we),
      .slot_data_idx(slot_data_idx),
      .data_line    (data_line),
      .slot_mshr_we (slot_mshr_we),
      .slot_mshr_idx(slot_mshr_idx),
      .mshr_line    (mshr_port_cpl_line),
      .r_start      (r_start),
      .r_take       (r_take),
      .r_line_done  (r_line_done),
      .r_line_idx   (r_line_idx),
      .eng_rvalid   (eng_rvalid),
      .eng_r        (eng_r),
      .eng_rready   (eng_rready),
      .r_held_valid (r_held_valid),
      .r_held_idx   (r_held_idx),
      .b_start      (b_start),
      .b_take       (b_take),
      .eng_bvalid   (eng_bvalid),
      .eng_b        (eng_b),
      .eng_bready   (eng_bready),
      .b_held_valid (b_held_valid),
      .b_held_idx   (b_held_idx),
      .b_sent_lines (b_sent_lines)
  );

  // ===========================================================================
  // Write line store
  // ===========================================================================
  dh_ram_1r1w #(
      .Depth(PortOutstanding),
      .Width(RamWidth)
  ) u_line_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .wmask(ram_wmask)
  );

  assign port_arb_req_wdata = ram_rdata[LineWidth-1:0];
  assign port_arb_req_wstrb = ram_rdata[RamWidth-1:LineWidth];

  // ===========================================================================
  // Head report
  // ===========================================================================
  localparam int unsigned RStallWidth = $clog2(RHeldCycles);

  typedef logic [RStallWidth-1:0] r_stall_count_t;

  // The count saturates one short of RHeldCycles, and a stall on top of it
  // completes the run that sets r_held
  logic           r_stall;
  logic           r_stall_full;
  r_stall_count_t r_stall_count_q;

  assign r_stall      = eng_rvalid && !eng_rready;
  assign r_stall_full = (r_stall_count_q == r_stall_count_t'(RHeldCycles - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_stall_count_q <= '0;
    end else if (!r_stall) begin
      r_stall_count_q <= '0;
    end else if (!r_stall_full) begin
      r_stall_count_q <= r_stall_count_q + r_stall_count_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_tag_head <= '0;
    end else begin
      port_tag_head.valid     <= |table_head_vec;
      port_tag_head.slot      <= entry_encode(table_head_vec);
      port_tag_head.wait_data <= |(table_head_vec & ~table_complete_vec);
      port_tag_head.r_held    <= r_stall && r_stall_full;
    end
  end

endmodule

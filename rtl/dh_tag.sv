// -----------------------------------------------------------------------------
// dh_tag.sv : four bank tag pipelines with MESI and PLRU
// -----------------------------------------------------------------------------
module dh_tag
  import dh_pkg::*;
#(
    parameter int unsigned NumPartitions = DefaultPartitions,
    parameter int unsigned CapacityKib   = DefaultCapacityKib
) (
    input  logic          clk,
    // rst_n also disables the bound assertions
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  pipe_op_t      arb_tag_op_i        [     NumBanks],
    input  part_cfg_t     csr_tag_part_cfg    [NumPartitions],
    input  logic          csr_tag_flush_hold,
    input  line_addr_t    csr_tag_flush_addr,
    input  trk_lookup_t   mshr_tag_lookup_t2  [     NumBanks],
    input  trk_member_t   mshr_tag_member_t2  [     NumBanks],
    input  trk_offer2_t   mshr_tag_offer      [     NumBanks],
    input  evict_lookup_t evict_tag_lookup_t2 [     NumBanks],
    input  evict_offer2_t evict_tag_offer     [     NumBanks],
    input  pull_offer2_t  evict_tag_pull_offer[     NumBanks],
    input  fill_state_t   mshr_tag_fill_f2    [     NumBanks],
    input  port_head_t    port_tag_head       [     MaxPorts],
    output data_op_t      tag_data_op_t2      [     NumBanks],
    output trk_alloc_t    tag_mshr_alloc_t3   [     NumBanks],
    output trk_merge_t    tag_mshr_merge_t3   [     NumBanks],
    output evict_alloc_t  tag_evict_alloc_t3  [     NumBanks],
    output evict_snoop_t  tag_evict_snoop_t3  [     NumBanks],
    output outcome_t      tag_outcome_t3      [     NumBanks],
    output perf_event_t   tag_csr_perf_t3     [     NumBanks]
);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    dh_tag_bank #(
        .NumPartitions(NumPartitions),
        .CapacityKib  (CapacityKib),
        .BankIndex    (b)
    ) u_bank (
        .clk                 (clk),
        .rst_n               (rst_n),
        .arb_tag_op_i        (arb_tag_op_i[b]),
        .csr_tag_part_cfg    (csr_tag_part_cfg),
        .csr_tag_flush_hold  (csr_tag_flush_hold),
        .csr_tag_flush_addr  (csr_tag_flush_addr),
        .mshr_tag_lookup_t2  (mshr_tag_lookup_t2[b]),
        .mshr_tag_member_t2  (mshr_tag_member_t2[b]),
        .mshr_tag_offer      (mshr_tag_offer[b]),
        .evict_tag_lookup_t2 (evict_tag_lookup_t2[b]),
        .evict_tag_offer     (evict_tag_offer[b]),
        .evict_tag_pull_offer(evict_tag_pull_offer[b]),
        .mshr_tag_fill_f2    (mshr_tag_fill_f2[b]),
        .port_tag_head       (port_tag_head),
        .tag_data_op_t2      (tag_data_op_t2[b]),
        .tag_mshr_alloc_t3   (tag_mshr_alloc_t3[b]),
        .tag_mshr_merge_t3   (tag_mshr_merge_t3[b]),
        .tag_evict_alloc_t3  (tag_evict_alloc_t3[b]),
        .tag_evict_snoop_t3  (tag_evict_snoop_t3[b]),
        .tag_outcome_t3      (tag_outcome_t3[b]),
        .tag_csr_perf_t3     (tag_csr_perf_t3[b])
    );
  end

endmodule

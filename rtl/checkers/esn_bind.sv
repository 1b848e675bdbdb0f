// Checker bindings for simulation
module esn_bind;

  bind esn_ram_1r1w esn_ram_1r1w_chk #(
      .Depth (Depth),
      .Slices(Slices)
  ) u_ram_1r1w_chk (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .we_i   (we_i),
      .waddr_i(waddr_i)
  );

  bind esn_sched esn_sched_chk u_sched_chk (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .core_all_clear_i          (core_all_clear_i),
      .seq_sched_alloc_valid_i   (seq_sched_alloc_valid_i),
      .sched_seq_alloc_ready_o   (sched_seq_alloc_ready_o),
      .seq_sched_alloc_job_i     (seq_sched_alloc_job_i),
      .sched_seq_alloc_slot_o    (sched_seq_alloc_slot_o),
      .sched_all_ctx_valid_o     (sched_all_ctx_valid_o),
      .sched_group_commit_valid_o(sched_group_commit_valid_o),
      .sched_group_commit_slot_o (sched_group_commit_slot_o),
      .group_sched_commit_done_i (group_sched_commit_done_i)
  );

endmodule

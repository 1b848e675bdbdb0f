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

endmodule

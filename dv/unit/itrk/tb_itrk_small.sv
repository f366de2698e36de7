module tb_itrk_small;

  tb_itrk #(
      .T0_W  (3),
      .NT    (2),
      .TAB_W (3),
      .RING_W(2),
      .UQ_W  (2)
  ) u_tb ();

endmodule

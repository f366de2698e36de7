module tb_trk_small;

  tb_trk #(
      .H      (3),
      .LOG2N  (3),
      .RING_W (3),
      .UQ_W   (2),
      .LATENCY(2)
  ) u_tb ();

endmodule

// Predictor and tracker unit bench, large build, lane L1
module tb_mvp_large;
  tb_mvp #(
      .Cfg (tme_pkg::TmeCfgLarge),
      .Lane(1)
  ) u_bench ();
endmodule

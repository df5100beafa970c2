// Predictor and tracker unit bench, small build
module tb_mvp_small;
  tb_mvp #(
      .Cfg (tme_pkg::TmeCfgSmall),
      .Lane(0)
  ) u_bench ();
endmodule

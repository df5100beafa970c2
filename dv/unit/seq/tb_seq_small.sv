// Sequencer unit bench, small build
module tb_seq_small;
  tb_seq #(.Cfg(tme_pkg::TmeCfgSmall)) u_bench ();
endmodule

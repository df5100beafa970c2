// Sequencer unit bench, large build
module tb_seq_large;
  tb_seq #(.Cfg(tme_pkg::TmeCfgLarge)) u_bench ();
endmodule

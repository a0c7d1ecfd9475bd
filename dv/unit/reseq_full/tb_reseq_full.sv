// Resequencer unit test at full size.
module tb_reseq_full;
  tb_reseq u_tb ();
endmodule

// Pair resync unit test in the pnr build, with its full adapter and class counts.
module tb_resync_pnr;
  tb_resync u_tb ();
endmodule

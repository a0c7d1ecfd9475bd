// Segmenter unit test in the build without multicast.
module tb_segmenter_nomc;
  tb_segmenter u_tb ();
endmodule

// Segmenter unit test in the build without packing.
module tb_segmenter_nopack;
  tb_segmenter u_tb ();
endmodule

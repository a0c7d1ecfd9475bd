// Segmenter unit test in the build without packing or multicast.
module tb_segmenter_nopack_nomc;
  tb_segmenter u_tb ();
endmodule

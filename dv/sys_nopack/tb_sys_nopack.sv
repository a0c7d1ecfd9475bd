module tb_sys_nopack;
  tb_sys u_sys ();
endmodule

module tb_sys_nopack_nomc;
  tb_sys u_sys ();
endmodule

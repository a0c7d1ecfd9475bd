module tb_sys_nomc;
  tb_sys u_sys ();
endmodule

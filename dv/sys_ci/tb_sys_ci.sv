module tb_sys_ci;
  tb_sys u_sys ();
endmodule

// RAM wrapper testbench on the macro models

module tb_l1c_ram_dp_macro;

  tb_l1c_ram_dp u_tb ();

endmodule

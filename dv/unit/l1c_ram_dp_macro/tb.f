+define+SYNTHESIS
-F ../../../rtl/mem/fakeram.f
-F ../l1c_ram_dp/tb.f
tb_l1c_ram_dp_macro.sv

fakeram7_256x256.sv
fakeram7_64x256.sv

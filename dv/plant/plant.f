dv/plant/kr_pi_model.sv
dv/plant/kr_plant.sv

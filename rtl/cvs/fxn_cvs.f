rtl/cvs/fxn_cvs_pkg.sv
rtl/cvs/fxn_cvs_desc.sv
rtl/cvs/fxn_cvs_seq.sv
rtl/cvs/fxn_cvs_walk.sv
rtl/cvs/fxn_cvs.sv
rtl/cvs/fxn_cvs_space_verify.sv
rtl/cvs/fxn_cvs_space_range.sv
rtl/cvs/fxn_cvs_space_spare.sv
rtl/cvs/fxn_cvs_space_list.sv
rtl/cvs/fxn_cvs_space_barrier.sv
rtl/cvs/fxn_cvs_space.sv

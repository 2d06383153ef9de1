+incdir+rtl/include
dv/top/acl_tb_pkg.sv
dv/top/acl_model.sv
dv/top/acl_model_test.sv

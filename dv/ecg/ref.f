// paths relative to this file (-F)
../common/pcp_tb_pkg.sv
tb_ecg_ref.sv

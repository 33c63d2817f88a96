+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/pkg/alb_reg_pkg.sv
${ALB_ROOT}/rtl/iq/alb_iq_table_pkg.sv
${ALB_ROOT}/dv/tb/alb_tb_pkg.sv
${ALB_ROOT}/dv/tb/tb_front_end.sv
${ALB_ROOT}/dv/tb/tb_model_selftest.sv

+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/pkg/alb_reg_pkg.sv
${ALB_ROOT}/dv/gls/tb_gls_reset.sv

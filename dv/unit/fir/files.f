+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
-F ${ALB_ROOT}/rtl/fir/fir.f
${ALB_ROOT}/dv/unit/fir/tb_fir.sv

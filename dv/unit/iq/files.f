+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
-F ${ALB_ROOT}/rtl/iq/iq.f
${ALB_ROOT}/dv/unit/iq/tb_iq.sv

+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
-F ${ALB_ROOT}/rtl/comp/comp.f
${ALB_ROOT}/dv/unit/comp/tb_comp.sv

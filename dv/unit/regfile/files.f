+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/pkg/alb_reg_pkg.sv
${ALB_ROOT}/rtl/common/alb_ram_1p.sv
-F ${ALB_ROOT}/rtl/regfile/regfile.f
${ALB_ROOT}/dv/unit/regfile/tb_regfile.sv
+incdir+${ALB_ROOT}/dv/unit/regfile

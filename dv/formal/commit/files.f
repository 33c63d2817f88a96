+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/pkg/alb_reg_pkg.sv
${ALB_ROOT}/dv/formal/common/alb_ram_1p.sv
-F ${ALB_ROOT}/rtl/regfile/regfile.f
${ALB_ROOT}/dv/formal/commit/tb_commit_props.sv
${ALB_ROOT}/dv/formal/commit/tb_formal_commit.sv

+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/rtl/common/alb_ram_2p.sv
-F ${ALB_ROOT}/rtl/packer/packer.f
${ALB_ROOT}/dv/unit/packer/tb_packer.sv

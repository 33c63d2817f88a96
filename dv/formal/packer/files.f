+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/dv/formal/common/alb_ram_2p.sv
-F ${ALB_ROOT}/rtl/packer/packer.f
${ALB_ROOT}/dv/formal/packer/tb_packer_props.sv
${ALB_ROOT}/dv/formal/packer/tb_formal_packer.sv

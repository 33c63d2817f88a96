-F ${ALB_ROOT}/dv/unit/packer/files.f
${ALB_ROOT}/dv/formal/packer/tb_packer_props.sv
${ALB_ROOT}/dv/formal/packer/tb_packer_bind.sv

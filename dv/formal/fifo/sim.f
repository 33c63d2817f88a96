-F ${ALB_ROOT}/dv/unit/packer/files.f
${ALB_ROOT}/dv/formal/fifo/tb_fifo_props.sv
${ALB_ROOT}/dv/formal/fifo/tb_fifo_bind.sv

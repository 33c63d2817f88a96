+incdir+${ALB_ROOT}/rtl/include
${ALB_ROOT}/rtl/pkg/alb_pkg.sv
${ALB_ROOT}/dv/formal/common/alb_ram_2p.sv
${ALB_ROOT}/rtl/packer/alb_out_fifo.sv
${ALB_ROOT}/dv/formal/fifo/tb_fifo_props.sv
${ALB_ROOT}/dv/formal/fifo/tb_formal_fifo.sv

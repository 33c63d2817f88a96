${ALB_ROOT}/rtl/packer/alb_payload_pack.sv
${ALB_ROOT}/rtl/packer/alb_out_fifo.sv
${ALB_ROOT}/rtl/packer/alb_line_packer.sv

${ALB_ROOT}/rtl/packer/alb_line_packer.sv

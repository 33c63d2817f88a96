${ALB_ROOT}/rtl/tx/alb_tx_gen.sv

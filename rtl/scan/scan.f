${ALB_ROOT}/rtl/scan/alb_scan_seq.sv

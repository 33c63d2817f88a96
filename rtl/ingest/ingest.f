${ALB_ROOT}/rtl/ingest/alb_adc_ingest.sv

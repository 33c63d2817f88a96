-f ${ALB_ROOT}/dv/tb/model_selftest.f

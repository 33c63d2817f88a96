-F ${ALB_ROOT}/dv/unit/regfile/files.f
${ALB_ROOT}/dv/formal/commit/tb_commit_props.sv
${ALB_ROOT}/dv/formal/commit/tb_commit_bind.sv

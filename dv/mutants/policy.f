rtl/gx_policy_quota.sv
rtl/gx_policy_flags.sv
rtl/gx_policy_threshold.sv
rtl/gx_policy_auto.sv
rtl/gx_policy_command.sv
rtl/gx_policy.sv

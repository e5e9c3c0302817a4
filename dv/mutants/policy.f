rtl/gx_policy_quota.sv
rtl/gx_policy_auto.sv
rtl/gx_policy.sv

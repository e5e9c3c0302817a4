rtl/gx_host_ingress.sv
rtl/gx_decode.sv
rtl/gx_host_egress.sv

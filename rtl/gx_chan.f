rtl/gx_chan_subq.sv
rtl/gx_chan_subq_bank.sv
rtl/gx_chan_wdrr.sv
rtl/gx_share_limiter.sv
rtl/gx_chan_select.sv
rtl/gx_chan_heads.sv
rtl/gx_chan_pool.sv
rtl/gx_chan_tracker_cpl.sv
rtl/gx_chan_tracker.sv
rtl/gx_chan_class_ports.sv
rtl/gx_chan_class_borrow.sv
rtl/gx_chan_class.sv
rtl/gx_chan_axi.sv
rtl/gx_chan_issue.sv
rtl/gx_chan.sv

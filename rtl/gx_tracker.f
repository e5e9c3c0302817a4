rtl/gx_hot_sketch.sv
rtl/gx_hot_table.sv
rtl/gx_hot_tracker.sv

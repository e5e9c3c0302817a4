[tasks]
share0 prove
share512 prove
share2048 prove
cover0 cover
cover512 cover

[options]
timeout 3600
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
share0: abc scorr; dc2; pdr
share2048: abc scorr; dc2; pdr
share512: abc pdr
cover: smtbmc yices

[script]
share0: read_slang -G SHARE=0 gx_pkg.sv gx_share_limiter.sv gx_rate_tier.sv gx_chan_wdrr.sv gx_wdrr_props.sv gx_wdrr_formal.sv --top gx_wdrr_formal
share512: read_slang -G SHARE=512 -G BURST_LIMIT=2 -G WINDOW_LIMIT=2 gx_pkg.sv gx_share_limiter.sv gx_rate_tier.sv gx_chan_wdrr.sv gx_wdrr_props.sv gx_wdrr_formal.sv --top gx_wdrr_formal
share2048: read_slang -G SHARE=2048 -G BURST_LIMIT=2 -G WINDOW_LIMIT=2 gx_pkg.sv gx_share_limiter.sv gx_rate_tier.sv gx_chan_wdrr.sv gx_wdrr_props.sv gx_wdrr_formal.sv --top gx_wdrr_formal
cover0: read_slang -G SHARE=0 gx_pkg.sv gx_share_limiter.sv gx_rate_tier.sv gx_chan_wdrr.sv gx_wdrr_props.sv gx_wdrr_formal.sv --top gx_wdrr_formal
cover512: read_slang -G SHARE=512 gx_pkg.sv gx_share_limiter.sv gx_rate_tier.sv gx_chan_wdrr.sv gx_wdrr_props.sv gx_wdrr_formal.sv --top gx_wdrr_formal
prep -top gx_wdrr_formal

[files]
../rtl/gx_pkg.sv
../rtl/gx_share_limiter.sv
../rtl/gx_rate_tier.sv
../rtl/gx_chan_wdrr.sv
gx_wdrr_props.sv
gx_wdrr_formal.sv

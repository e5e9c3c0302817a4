+define+GX_RAM_MACROS
-f rtl/gx_top_layout.f
-f rtl/gx_macros.f

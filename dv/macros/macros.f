+define+GX_RAM_MACROS
-f rtl/gx_macros.f
-f dv/macros/models.f

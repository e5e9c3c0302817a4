-f dv/macros/macros.f
-f dv/tb/top_small.f

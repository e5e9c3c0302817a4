-f dv/macros/macros.f
-f dv/top.f

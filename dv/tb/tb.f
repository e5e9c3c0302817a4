--timescale 1ns/1ps
-f dv/tb/bench.f
-f dv/tests/tests.f

-f dv/tb/tb.f
-GSMALL=1

-f dv/tb/top.f
--two-state=random:7
--two-state-module sxb_top

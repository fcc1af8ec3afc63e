rtl/pkg/glj_pkg.sv
-f dv/top/env.f

-f rtl/top/top.f
-f dv/nand/nand.f
+incdir+dv/ref
+define+IDN_ENV_HAVE_REF
dv/ref/idn_ref_pkg.sv
+incdir+dv/env
+incdir+dv/top/tests
dv/env/idn_env_pkg.sv
dv/env/idn_env_if.sv
dv/env/idn_axi_if.sv
dv/env/idn_apb_if.sv
dv/env/idn_axi_checker.sv
dv/env/idn_apb_checker.sv
dv/top/idn_top_test_pkg.sv
dv/top/tb_idn_top.sv

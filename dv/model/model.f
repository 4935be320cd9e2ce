// Reference model package (needs the shared packages of rtl/pkg compiled before it).
+incdir+.
idscp_model_pkg.sv

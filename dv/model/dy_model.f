rtl/pkg/dy_pkg.sv
+incdir+dv/model
dv/model/dy_model_pkg.sv

// Reference-model self test: the model alone, no RTL.
-F ../../../rtl/pkg/pkg.f
-F ../../model/model.f
tb_model.sv

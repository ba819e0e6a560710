-f rtl/shared.f
dv/unit/wrapper/tb_wrapper.sv

+incdir+rtl/include
rtl/uod_ref_credit.v
rtl/uod_ref_slot.v
rtl/uod_ref_laneb.v
rtl/uod_ref.v
dv/sva/uod_ref_sva.sv
dv/unit/uod_ref_tb.sv

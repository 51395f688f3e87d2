-f rtl/common.f
rtl/const/rf_const.sv

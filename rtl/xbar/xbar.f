rtl/xbar/alk_xbar.v

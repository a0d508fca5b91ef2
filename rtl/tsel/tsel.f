rtl/tsel/alk_tsel_launch.v
rtl/tsel/alk_tsel.v

-f rtl/gb_ks.f
rtl/units/gb_auto.v
rtl/units/gb_auto_lanes.v
rtl/units/gb_auto_obuf.v
rtl/units/gb_auto_remap.v

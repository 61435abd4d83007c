// 8-port build for layout
+define+TG_NUM_PORTS=8
-f rtl/tg_switch.f

// 32-port build, the one shipped
+define+TG_NUM_PORTS=32
-f rtl/tg_switch.f

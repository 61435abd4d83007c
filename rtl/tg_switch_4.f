// 4-port build with 8 pages a port, for the proofs
+define+TG_NUM_PORTS=4
+define+TG_PAGES_PER_PORT=8
-f rtl/tg_switch.f

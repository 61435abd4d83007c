rtl/tg_pkg.sv
rtl/egress/tg_egress_pkg.sv
rtl/egress/tg_egress_parse.sv
rtl/egress/tg_ptp_patch.sv
rtl/egress/tg_editor_settings.sv
rtl/egress/tg_editor.sv
rtl/chk/tg_egress_ptp_chk.sv
dv/unit/editor/tb_editor.sv

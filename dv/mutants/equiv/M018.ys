# M018 against the unmutated parser, seen through the fields the forwarding
# decision reads; run from build/mutants/M018 with the base tree beside it
plugin -i slang
read_slang -DTG_NUM_PORTS=8 ../base/rtl/tg_pkg.sv ../base/rtl/lookup/tg_parser.sv ../../../dv/mutants/equiv/tg_parser_view.sv --top tg_parser_view
hierarchy -top tg_parser_view
proc; flatten; opt_clean; async2sync; opt
rename tg_parser_view gold
design -stash gold
read_slang -DTG_NUM_PORTS=8 rtl/tg_pkg.sv rtl/lookup/tg_parser.sv ../../../dv/mutants/equiv/tg_parser_view.sv --top tg_parser_view
hierarchy -top tg_parser_view
proc; flatten; opt_clean; async2sync; opt
rename tg_parser_view gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert

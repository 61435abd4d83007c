# M034 against the unmutated framer of the 8-port build; run from
# build/mutants/M034 with the base tree beside it. The zero-extended deficit
# is widened again by the sum it feeds, so the two should match bit for bit.
plugin -i slang
read_slang -DTG_NUM_PORTS=8 ../base/rtl/tg_pkg.sv ../base/rtl/egress/tg_egress_pkg.sv ../base/rtl/common/tg_crc32_16.sv ../base/rtl/egress/tg_framer.sv --top tg_framer
hierarchy -top tg_framer
proc; flatten; memory; opt_clean; async2sync; opt
rename tg_framer gold
design -stash gold
read_slang -DTG_NUM_PORTS=8 rtl/tg_pkg.sv rtl/egress/tg_egress_pkg.sv rtl/common/tg_crc32_16.sv rtl/egress/tg_framer.sv --top tg_framer
hierarchy -top tg_framer
proc; flatten; memory; opt_clean; async2sync; opt
rename tg_framer gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert

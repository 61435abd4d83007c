# M024 against the unmutated CPU egress FIFO of the 32-port build; run from
# build/mutants/M024 with the base tree beside it. The FIFO RAM is cut out on
# both sides, so its read data is a shared input and its write and read ports
# are outputs that must match.
plugin -i slang
read_slang -DTG_NUM_PORTS=32 --empty-blackboxes ../base/rtl/tg_pkg.sv ../../../dv/mutants/equiv/tg_ram_1r1w_ports.sv ../base/rtl/common/tg_fifo_small.sv ../base/rtl/cpu/tg_cpu_extract.sv --top tg_cpu_extract
hierarchy -top tg_cpu_extract
proc; memory; opt_clean; async2sync; opt
expose -evert tg_cpu_extract/u_fifo_ram
rename tg_cpu_extract gold
design -stash gold
read_slang -DTG_NUM_PORTS=32 --empty-blackboxes rtl/tg_pkg.sv ../../../dv/mutants/equiv/tg_ram_1r1w_ports.sv rtl/common/tg_fifo_small.sv rtl/cpu/tg_cpu_extract.sv --top tg_cpu_extract
hierarchy -top tg_cpu_extract
proc; memory; opt_clean; async2sync; opt
expose -evert tg_cpu_extract/u_fifo_ram
rename tg_cpu_extract gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert

yosys -import
read_slang -F rtl/nlu/nlu.f --top gw_nlu_top
hierarchy -check -top gw_nlu_top
yosys proc
opt_clean
check -assert
select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
tee -o build/elab/nlu_stat.txt stat

yosys -import
read_slang -F rtl/gw.f --top gw_top
hierarchy -check -top gw_top
yosys proc
opt_clean
check -assert
select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
tee -o build/elab/stat.txt stat

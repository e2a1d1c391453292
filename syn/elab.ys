# Elaboration check of the whole design
read_slang -D SYNTHESIS -f rtl/top/top.f --top pbd_top
hierarchy -check -top pbd_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat

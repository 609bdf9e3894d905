# Elaboration checks on the whole design
hierarchy -check
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$aldff
tee -o build/elab_stat.txt stat

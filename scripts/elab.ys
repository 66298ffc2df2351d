read_slang -D SYNTHESIS -F rtl/eel_core.f --top eel_core
hierarchy -check -top eel_core
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat

read_slang --top tu_tm -f rtl/tu_tm.f
hierarchy -check -top tu_tm
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert

design -reset
read_slang --top tu_tm_layout -f rtl/tu_tm.f syn/tu_tm_layout.sv
hierarchy -check -top tu_tm_layout
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert

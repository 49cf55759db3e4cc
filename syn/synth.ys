# Full-size LLC synthesis

# Read the design with the memory macros as black boxes
read_slang -D SYNTHESIS -D BBL_ASAP7_MACROS --ignore-assertions --keep-hierarchy -Irtl/include -f rtl/bbl_llc.f syn/bbl_macros_bb.v --top bbl_llc
hierarchy -check -top bbl_llc

# Map to generic gates without ABC. At full size ABC runs for more than half
# an hour on the protocol block alone, and the layout flow maps cells itself.
synth -top bbl_llc -noabc

# Reject latches and report cells per module
select -assert-none t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_* t:$dlatch t:$adlatch t:$sr
tee -o build/synth/stat.txt stat
check -assert

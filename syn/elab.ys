# Elaboration checks

proc
flatten

# Reject latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Reject loops and undriven or multiply driven nets
check -assert

# Reject unassigned variables
# The slang frontend drives a variable that nothing assigns from a constant X buffer,
# which check accepts as driven. Turn X buffers into free inputs and reject any.
setundef -anyseq t:$buf
select -assert-none t:$anyseq

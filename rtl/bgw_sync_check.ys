# =============================================================================
# bgw_sync_check.ys
# Synchronizer wrappers' first stages feed only their second
# =============================================================================
# The design is read with read_slang --keep-hierarchy, which gives every
# instance a module of its own, so each bgw_*sync* module is one wrapper.

proc
opt_clean

# Wrapper flattened into its parent
select -assert-none */w:*.meta_q

# Wrapper with neither a first stage nor a wrapper inside
select -assert-none bgw_*sync* bgw_*sync*/w:meta_q %m %d bgw_*sync* %C %m %d

# First stage on a port
select -assert-none bgw_*sync*/x:meta_q

# First stage read at a port other than D
select -assert-none bgw_*sync*/w:meta_q %co1:-[D] bgw_*sync*/w:meta_q %d

# First stage read by a cell other than the second stage
select -assert-none bgw_*sync*/w:meta_q %co1 bgw_*sync*/w:meta_q %d bgw_*sync*/w:sync_q %ci1:+[Q] %d

# First stages checked
select -count bgw_*sync*/w:meta_q

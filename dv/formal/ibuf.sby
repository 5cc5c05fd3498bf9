# Instruction buffer flow at its full size, bounded

[tasks]
prove
cover

[options]
timeout 1800
prove: mode bmc
prove: depth 7
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
# Read the list that the make target flattens beside the work folder. The
# cover task adds the cover points of the checker.
prove: read_slang -D LVF_FORMAL --top lvf_ibuf_formal -f ../../files.f
cover: read_slang -D LVF_FORMAL -D LVF_FORMAL_COVER --top lvf_ibuf_formal -f ../../files.f
prep -top lvf_ibuf_formal

# Count the properties, so that a lost define or bind cannot pass an empty
# proof and an added assumption is seen
prove: select -assert-count 2 t:$check r:FLAVOR=assert %i
prove: select -assert-count 3 t:$check r:FLAVOR=assume %i
cover: select -assert-count 4 t:$check r:FLAVOR=cover %i

# Map the entries and their read muxes to single bits, so that the bits no
# property reads are dropped
memory_map
opt -fast
techmap
opt -fast

# FTQ proofs at eight entries

[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
# Read the list that the make target flattens beside the work folder
read_slang -D LVF_FORMAL -G ENTRIES=8 --top lvf_ftq_formal -f ../../files.f
prep -top lvf_ftq_formal

# Count the properties, so that a lost define or bind cannot pass an empty
# proof and an added assumption is seen
prove: select -assert-count 21 t:$check r:FLAVOR=assert %i
prove: select -assert-count 6 t:$check r:FLAVOR=assume %i
cover: select -assert-count 9 t:$check r:FLAVOR=cover %i

# Request queue kills

[tasks]
prove
cover

[options]
timeout 1800
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
# Read the list that the make target flattens beside the work folder. The
# cover task adds the cover points of the checker.
prove: read_slang -D LVF_FORMAL --top lvf_rq_formal -f ../../files.f
cover: read_slang -D LVF_FORMAL -D LVF_FORMAL_COVER --top lvf_rq_formal -f ../../files.f
prep -top lvf_rq_formal

# Count the properties, so that a lost define or bind cannot pass an empty
# proof and an added assumption is seen
prove: select -assert-count 14 t:$check r:FLAVOR=assert %i
prove: select -assert-count 9 t:$check r:FLAVOR=assume %i
cover: select -assert-count 8 t:$check r:FLAVOR=cover %i

# Write-stage proof of bedrock_ram_write_stage (ADDR_W 6, DATA_W 8) under a free rst_ni: the RAM's
# enable, address and data are the registered request of two edges back, committed only with
# rst_ni high at both edges, and a RAM word changes only to a whole requested byte at its address.
# Run from the repository root (sby --prefix <work dir>); paths in [files] are relative to it.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -I . bedrock_ram_write_stage.sv fv_ram_write_stage.sv --top fv_ram_write_stage -G ADDR_W=6 -G DATA_W=8
prep -top fv_ram_write_stage

[files]
rtl/bedrock_assert.svh
rtl/mem/bedrock_ram_write_stage.sv
formal/fv_ram_write_stage.sv

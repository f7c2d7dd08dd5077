# Port proof of bedrock_progmem under a free rst_ni, on a formal stand-in of its macro that stores
# one word at a free, fixed address: the macro's enables, address and data are the port register
# of the last edge (enables gated by rst_ni at that edge), and a read of the watched word returns
# the last word written there through the port, two edges after its request.
# Run from the repository root (sby --prefix <work dir>); paths in [files] are relative to it.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -I . bedrock_pkg.sv fakeram7_2048x39_formal.sv bedrock_progmem.sv fv_progmem.sv --top fv_progmem
prep -top fv_progmem

[files]
rtl/bedrock_pkg.sv
rtl/bedrock_assert.svh
rtl/mem/bedrock_progmem.sv
formal/fakeram7_2048x39_formal.sv
formal/fv_progmem.sv

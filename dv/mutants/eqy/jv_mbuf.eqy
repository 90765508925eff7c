[gold]
read_slang -D SYNTHESIS -I @GOLD@ @GOLD@/jv_pkg.sv @GOLD@/jv_ram_pkg.sv @GOLD@/jv_ram_1r1w.sv @GOLD@/jv_fifo.sv @GOLD@/jv_mbuf.sv --top jv_mbuf
prep -top jv_mbuf
memory_map

[gate]
read_slang -D SYNTHESIS -I @GATE@ @GATE@/jv_pkg.sv @GATE@/jv_ram_pkg.sv @GATE@/jv_ram_1r1w.sv @GATE@/jv_fifo.sv @GATE@/jv_mbuf.sv --top jv_mbuf
prep -top jv_mbuf
memory_map

[strategy sat]
use sat
depth 5

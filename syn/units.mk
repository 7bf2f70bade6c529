SYNTH_UNITS := \
  atk_timebase \
  atk_port_ingress \
  atk_ingress_parser \
  atk_ingress_header \
  atk_ingress_walker \
  atk_key_extract \
  atk_key_hash \
  atk_verdict_delay \
  atk_sequencer \
  atk_seq_index \
  atk_join_xbar \
  atk_join_bank \
  atk_pkt_buffer \
  atk_record_writer \
  atk_ring_dma \
  atk_delay_stats \
  atk_csr

# LARGE-BUILD PARAMETERS
UNIT_PARAMS_atk_timebase       := -GNUM_PORTS=8
UNIT_PARAMS_atk_port_ingress   := -GDATA_W=128 -GPORT=0 -GNUM_FEEDS=32 -GNUM_BANKS=8 -GNUM_BUCKETS=2048 \
                                  -GNUM_DOMAINS=64 -GNUM_TEMPLATES=64
UNIT_PARAMS_atk_ingress_parser := -GDATA_W=128 -GPORT=0 -GNUM_FEEDS=32
UNIT_PARAMS_atk_ingress_header := -GDATA_W=128 -GPORT=0 -GNUM_FEEDS=32
UNIT_PARAMS_atk_ingress_walker := -GDATA_W=128 -GPORT=0 -GPL_DEPTH=6
UNIT_PARAMS_atk_key_extract    := -GDATA_W=128 -GNUM_DOMAINS=64 -GNUM_TEMPLATES=64
UNIT_PARAMS_atk_key_hash       := -GNUM_BANKS=8 -GNUM_BUCKETS=2048
UNIT_PARAMS_atk_verdict_delay  := -GNUM_FEEDS=32 -GKEY_LAT=4
UNIT_PARAMS_atk_sequencer      := -GFEED=0 -GNUM_PORTS=8 -GSEQ_W=64
UNIT_PARAMS_atk_seq_index      := -GDEPTH=80
UNIT_PARAMS_atk_join_xbar      := -GNUM_PORTS=8 -GNUM_BANKS=8
UNIT_PARAMS_atk_join_bank      := -GBANK=0 -GNUM_BUCKETS=2048 -GNUM_WAYS=4 -GNUM_DOMAINS=64
UNIT_PARAMS_atk_pkt_buffer     := -GNUM_PORTS=8 -GDATA_W=128 -GNUM_FEEDS=32 -GNUM_CELLS=1024 -GNUM_BUF_BANKS=16
UNIT_PARAMS_atk_record_writer  := -GNUM_PORTS=8 -GNUM_FEEDS=32 -GNUM_BANKS=8 -GNUM_DOMAINS=64
UNIT_PARAMS_atk_ring_dma       := -GQUEUE_DEPTH=16 -GMAX_BURSTS=4
UNIT_PARAMS_atk_delay_stats    := -GNUM_BANKS=8 -GNUM_FEEDS=32 -GNUM_DOMAINS=64 -GNUM_HISTS=64
UNIT_PARAMS_atk_csr            := -GNUM_PORTS=8 -GNUM_FEEDS=32 -GNUM_BANKS=8 -GNUM_DOMAINS=64 -GNUM_TEMPLATES=64 \
                                  -GNUM_CELLS=1024

# PATHS TO WATCH
# Endpoint groups whose worst register path each run of the unit reports
# (paths.rpt and the summary), as name=pin pattern.
UNIT_PATHS_atk_pkt_buffer := alloc_used=u_alloc.used_reg*/D alloc_avail=u_alloc.avail_reg*/D \
                             link_address=*link_ram*/raddr_in*
UNIT_PATHS_atk_fh_large   := now_sequencer=*u_sequencer/now_ts*

# RESET INPUTS
UNIT_RESETS_atk_ring_dma := rst axi_rst
UNIT_RESETS_atk_fh_large := rst axi_rst
UNIT_RESETS_atk_fh_small := rst axi_rst

# BLACK BOXES
# The large build takes each sequencer as a black box timed by the model of
# the unit's netlist, because 32 flat sequencers need more memory than the
# machine has. The port ingress units and the join banks stay flat because
# their models fail the check: an output that shares its net with loads inside
# the unit comes out up to 29 ps (ingress) and 138 ps (bank, init_done) short.
UNIT_BOXES_atk_fh_large := atk_sequencer

# =============================================================================
# m24.eqy : thc_top against its m24 mutant
# =============================================================================

# The units around thc_top are the same black box on both sides. thc_csr is
# elaborated, so the error vector is compared where the registers and ports
# of thc_top read it.

[gold]
read_slang -DTHC_NO_ASSERT -f gold.f --top thc_top --blackboxed-module thc_fab_port --blackboxed-module thc_in_trk --blackboxed-module thc_out_trk --blackboxed-module thc_pack --blackboxed-module thc_peer --blackboxed-module thc_plane --blackboxed-module thc_rsp_dispatch --blackboxed-module thc_rsp_merge --blackboxed-module thc_route --blackboxed-module thc_rst_sync --blackboxed-module thc_snp_retry --blackboxed-module thc_txn --blackboxed-module thc_unpack
prep -flatten -top thc_top

[gate]
read_slang -DTHC_NO_ASSERT -f gate.f --top thc_top --blackboxed-module thc_fab_port --blackboxed-module thc_in_trk --blackboxed-module thc_out_trk --blackboxed-module thc_pack --blackboxed-module thc_peer --blackboxed-module thc_plane --blackboxed-module thc_rsp_dispatch --blackboxed-module thc_rsp_merge --blackboxed-module thc_route --blackboxed-module thc_rst_sync --blackboxed-module thc_snp_retry --blackboxed-module thc_txn --blackboxed-module thc_unpack
prep -flatten -top thc_top

# one partition for the whole top, which is small once the units are boxed
[collect *]
group *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices

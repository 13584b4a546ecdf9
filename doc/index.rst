.. ============================================================================
.. index.rst : documentation index
.. ============================================================================

=========================
Hermanus-RDMA
=========================

Hermanus-RDMA is a hardware reliable transport engine for RDMA and
NVMe-over-fabric traffic. It is described by the documents below.

* Hermanus-RDMA interface specification: ports, wire format, behaviour and
  registers.
* Hermanus-RDMA architecture: units, pipelines, RAMs and budgets.
* Hermanus-RDMA verification plan: testbench, reference model and tests.
* Hermanus-RDMA design review: review findings and their fixes.
* Hermanus-RDMA protocol model: rumur models of the retry and NACK protocol,
  what they check and what they leave out.

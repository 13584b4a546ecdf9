.. ============================================================================
.. index.rst : documentation index
.. ============================================================================

=========================
Hermanus-RDMA
=========================

Hermanus-RDMA is a hardware reliable transport engine for RDMA and
NVMe-over-fabric traffic.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review

Geranium-VENC
=============

.. toctree::
   :maxdepth: 2

   interface
   architecture
   verification
   design_review
   known_issues
   release_notes

==================
Known Issues
==================

1. List
=======

Every open item of the block is listed here with its reason. Table 1 gives the
list.

.. table:: Table 1. Known issues

   ===  ==================================================================  ==========================================================
   #    Item                                                                Reason
   ===  ==================================================================  ==========================================================
   ===  ==================================================================  ==========================================================

# the virtual clock of the port delays follows the tree from here on; the setting is kept in the
# database, so clock tree synthesis repairs port paths against the tree it has just built
align_virtual_clocks -follow

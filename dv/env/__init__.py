"""pyuvm verification environment of the ogv_top level."""

// a unit built alone has interfaces as top ports, whose far side lies outside the build
--allow-toplevel-iface-ports
